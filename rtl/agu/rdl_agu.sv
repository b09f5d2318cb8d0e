// Address pipes

module rdl_agu
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
#(
    localparam int unsigned IDLE_WIDTH = $clog2(PIPE_COUNT + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Fresh operands from the port register
    input logic [PIPE_COUNT-1:0] top_agu_issue_valid_ag_i,
    input addr_issue_t [PIPE_COUNT-1:0] top_agu_issue_ag_i,
    input xlate_ctx_t top_agu_xlate_ctx_i,

    // Flush
    input logic   top_agu_flush_valid_i,
    input flush_t top_agu_flush_i,

    // Load queue
    output lq_ptr_t [PIPE_COUNT-1:0] agu_lq_info_index_ag_o,
    input lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag_i,
    input logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag_i,
    input lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag_i,
    output logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag_o,
    output logic [PIPE_COUNT-1:0] agu_lq_park_valid_ag_o,
    output park_t [PIPE_COUNT-1:0] agu_lq_park_ag_o,
    output logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb_o,
    output lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb_o,

    // Color eligibility and port monitor
    input entry_color_t [PIPE_COUNT-1:0] lq_agu_color_ag_i,
    input logic lq_agu_color_held_ag_i,
    input logic mdp_agu_color_enable_i,
    input color_t mdp_agu_global_color_i,
    output logic [IDLE_WIDTH-1:0] agu_mdp_idle_slots_ag_o,

    // Line marks for loads in the pipes
    output logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_valid_o,
    output line_addr_t [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_o,
    input logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] rchk_agu_line_mark_i,

    // Store queue
    output sq_ptr_t [PIPE_COUNT-1:0] agu_sq_info_index_ag_o,
    input sq_info_t [PIPE_COUNT-1:0] sq_agu_info_ag_i,
    input logic sq_agu_issue_valid_ag_i,
    input sq_issue_t sq_agu_issue_ag_i,
    output logic agu_sq_issue_grant_ag_o,
    output logic [PIPE_COUNT-1:0] agu_sq_park_valid_ag_o,
    output park_t [PIPE_COUNT-1:0] agu_sq_park_ag_o,
    output logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_o,
    output sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_o,
    input logic sq_agu_oldest_unknown_valid_i,
    input sq_ptr_t sq_agu_oldest_unknown_i,

    // Forwarding lookups
    output logic [PIPE_COUNT-1:0] agu_fwd_valid_tag_o,
    output fwd_req_t [PIPE_COUNT-1:0] agu_fwd_tag_o,
    input fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_i,
    input fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data_i,

    // Offer a drain only when none is in flight
    input logic sb_agu_drain_valid_ag_i,
    input logic sb_agu_drain_urgent_ag_i,
    input sb_drain_req_t sb_agu_drain_ag_i,
    output logic agu_sb_drain_grant_ag_o,
    output logic agu_sb_drain_result_valid_wb_o,
    output sb_drain_result_t agu_sb_drain_result_wb_o,

    // Translation
    output logic   [PIPE_COUNT-1:0] agu_tlb_lookup_valid_ag_o,
    output addr_t  [PIPE_COUNT-1:0] agu_tlb_lookup_addr_ag_o,
    output logic   [PIPE_COUNT-1:0] agu_tlb_lookup_store_ag_o,
    input  paddr_t [PIPE_COUNT-1:0] tlb_agu_paddr_tag_i,
    input  logic   [PIPE_COUNT-1:0] tlb_agu_fault_tag_i,
    input  logic   [PIPE_COUNT-1:0] tlb_agu_miss_tag_i,
    input  logic   [PIPE_COUNT-1:0] tlb_agu_pmp_fault_data_i,

    // Cache tags and banks
    input logic [PIPE_COUNT-1:0] dc_agu_tag_block_ag_i,
    output logic [PIPE_COUNT-1:0] agu_dc_tag_read_valid_ag_o,
    output set_index_t [PIPE_COUNT-1:0] agu_dc_tag_read_set_ag_o,
    output cache_tag_t [PIPE_COUNT-1:0] agu_dc_lookup_tag_tag_o,
    input dc_lookup_t [PIPE_COUNT-1:0] dc_agu_lookup_tag_i,
    output logic [PIPE_COUNT-1:0] agu_dc_bank_req_valid_tag_o,
    output dc_bank_req_t [PIPE_COUNT-1:0] agu_dc_bank_req_tag_o,
    input logic [PIPE_COUNT-1:0] dc_agu_bank_grant_tag_i,
    input data_t [PIPE_COUNT-1:0] dc_agu_read_data_i,
    output logic agu_dc_drain_write_valid_wb_o,
    output dc_drain_write_t agu_dc_drain_write_wb_o,

    // Misses
    output logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data_o,
    output mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data_o,
    input mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data_i,

    // Store buffer writeback of atomics and fences
    input logic sb_agu_wb_valid_i,
    input writeback_t sb_agu_wb_i,
    output logic agu_sb_wb_ready_o,

    // Writeback port register
    output logic [PIPE_COUNT-1:0] agu_top_wb_valid_o,
    output writeback_t [PIPE_COUNT-1:0] agu_top_wb_o
);

  localparam int unsigned DRAIN_PIPE = 0;
  localparam int unsigned DRAIN_WAIT_WIDTH = 3;
  localparam logic [DRAIN_WAIT_WIDTH-1:0] DRAIN_WAIT_LIMIT = 3'd7;
  localparam int unsigned CANDIDATE_COUNT = PIPE_COUNT;
  localparam int unsigned BYTE_WIDTH = 8;

  // Operation entering TAG
  typedef struct packed {
    logic [QUEUE_PTR_WIDTH-1:0] index;
    rob_tag_t rob_tag;
    mem_size_e size;
    logic is_unsigned;
    sq_ptr_t sq_boundary;
    logic exception;
    exc_cause_e cause;
    data_t vaddr;
    byte_mask_t mask;
    color_t issue_color;
    logic ordered;
  } tag_stage_t;

  // Operation entering DATA
  typedef struct packed {
    logic [QUEUE_PTR_WIDTH-1:0] index;
    rob_tag_t rob_tag;
    mem_size_e size;
    logic is_unsigned;
    logic exception;
    exc_cause_e cause;
    logic walk_wait;
    data_t vaddr;
    logic [PPN_WIDTH-1:0] ppn;
    byte_mask_t mask;
    dc_lookup_t lookup;
    logic bank_grant;
    logic store_race;
    logic marked;
    color_t issue_color;
    logic ordered;
  } data_stage_t;

  // Operation in the writeback port register
  typedef struct packed {
    logic [QUEUE_PTR_WIDTH-1:0] index;
    rob_tag_t rob_tag;
    logic done;
    logic exception;
    exc_cause_e cause;
    wait_t wait_on;
    paddr_t paddr;
    byte_mask_t mask;
    way_index_t way;
    data_t data;
    logic marked;
    color_t issue_color;
    logic ordered;
  } wb_stage_t;

  function automatic logic lq_younger(logic [QUEUE_PTR_WIDTH-1:0] index, lq_ptr_t flush_index);
    return !lq_ptr_older(lq_ptr_t'(index), flush_index);
  endfunction

  function automatic logic sq_younger(logic [QUEUE_PTR_WIDTH-1:0] index, sq_ptr_t flush_index);
    return !sq_ptr_older(sq_ptr_t'(index), flush_index);
  endfunction

  // Every store older than the boundary has a known address. Forwarding then gives the load
  // its final value, so the retire check need not hold it back.
  function automatic logic stores_known(logic unknown_valid, sq_ptr_t unknown, sq_ptr_t boundary);
    return !unknown_valid || !sq_ptr_older(unknown, boundary);
  endfunction

  function automatic logic state_owned(mesi_e state);
    return (state == MESI_E) || (state == MESI_M);
  endfunction

  // Widen a parked VA, which passed the range check when it was parked
  function automatic data_t widen_vaddr(addr_t addr, logic translate);
    return translate ? {{(XLEN - ADDR_WIDTH) {addr[ADDR_WIDTH-1]}}, addr} : XLEN'(addr);
  endfunction

  function automatic data_t expand_mask(byte_mask_t mask);
    data_t expanded;
    for (int unsigned byte_index = 0; byte_index < DW_BYTES; byte_index++) begin
      expanded[byte_index*BYTE_WIDTH+:BYTE_WIDTH] = {BYTE_WIDTH{mask[byte_index]}};
    end
    return expanded;
  endfunction

  // Pipe state
  logic [PIPE_COUNT-1:0] tag_load_valid_q;
  logic [PIPE_COUNT-1:0] tag_store_valid_q;
  logic tag_drain_valid_q;
  tag_stage_t [PIPE_COUNT-1:0] tag_q;

  logic [PIPE_COUNT-1:0] data_load_valid_q;
  logic [PIPE_COUNT-1:0] data_store_valid_q;
  logic data_drain_valid_q;
  data_stage_t [PIPE_COUNT-1:0] data_q;

  logic [PIPE_COUNT-1:0] wb_load_valid_q;
  logic [PIPE_COUNT-1:0] wb_store_valid_q;
  logic wb_drain_valid_q;
  logic [PIPE_COUNT-1:0] wb_port_valid_q;
  wb_stage_t [PIPE_COUNT-1:0] wb_q;

  logic [DRAIN_WAIT_WIDTH-1:0] drain_wait_count_q;
  logic [DRAIN_WAIT_WIDTH-1:0] drain_wait_count_d;

  // AG stage

  logic translate;
  logic sv48;

  logic [PIPE_COUNT-1:0] fresh_load;
  logic [PIPE_COUNT-1:0] fresh_live;
  logic [PIPE_COUNT-1:0] fresh_fault;
  logic [PIPE_COUNT-1:0] fresh_eligible;
  logic [PIPE_COUNT-1:0] fresh_ordered;
  data_t [PIPE_COUNT-1:0] fresh_vaddr;
  exc_cause_e [PIPE_COUNT-1:0] fresh_cause;
  mem_opcode_t [PIPE_COUNT-1:0] fresh_opcode;
  tag_stage_t [PIPE_COUNT-1:0] fresh_stage;

  logic sq_replay_live;
  tag_stage_t sq_replay_stage;
  logic [CANDIDATE_COUNT-1:0] lq_replay_live;
  logic [CANDIDATE_COUNT-1:0] lq_replay_ordered;
  tag_stage_t [CANDIDATE_COUNT-1:0] lq_replay_stage;

  logic drain_busy;
  logic drain_ready;
  logic drain_first;
  tag_stage_t drain_stage;

  logic [PIPE_COUNT-1:0] pipe_taken;
  logic [PIPE_COUNT-1:0] select_fresh;
  logic [PIPE_COUNT-1:0] select_sq;
  logic [CANDIDATE_COUNT-1:0][PIPE_COUNT-1:0] select_lq;
  logic select_drain;
  logic store_placed;
  logic load_placed;

  logic [PIPE_COUNT-1:0] ag_load;
  logic [PIPE_COUNT-1:0] ag_store;
  logic ag_drain;
  tag_stage_t [PIPE_COUNT-1:0] ag_stage;

  // Decode the translation context
  assign translate = (top_agu_xlate_ctx_i.priv != PRIV_MACHINE)
      && (top_agu_xlate_ctx_i.mode != SATP_BARE);
  assign sv48 = top_agu_xlate_ctx_i.mode == SATP_SV48;

  // Add and check the fresh operands
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_fresh
    addr_issue_t issue;
    // The predictor index serves the predicted modes only
    // verilator lint_off UNUSEDSIGNAL
    lq_info_t lq_info;
    sq_info_t sq_info;
    // verilator lint_on UNUSEDSIGNAL
    rob_tag_t rob_tag;
    logic lq_flushed;
    logic sq_flushed;

    assign issue = top_agu_issue_ag_i[pipe];
    assign lq_info = lq_agu_info_ag_i[pipe];
    assign sq_info = sq_agu_info_ag_i[pipe];

    // Read the entry fields
    assign agu_lq_info_index_ag_o[pipe] = lq_ptr_t'(issue.index);
    assign agu_sq_info_index_ag_o[pipe] = sq_ptr_t'(issue.index);

    assign fresh_load[pipe] = issue.target == QUEUE_LQ;
    assign fresh_opcode[pipe] = fresh_load[pipe] ? lq_info.opcode : sq_info.opcode;
    assign rob_tag = fresh_load[pipe] ? lq_info.rob_tag : sq_info.rob_tag;

    rdl_agu_addr u_addr (
        .base_i(issue.base),
        .offset_i(issue.offset),
        .size_i(fresh_opcode[pipe].size),
        .store_i(!fresh_load[pipe]),
        .translate_i(translate),
        .sv48_i(sv48),
        .vaddr_o(fresh_vaddr[pipe]),
        .exception_o(fresh_fault[pipe]),
        .cause_o(fresh_cause[pipe])
    );

    // Drop operands the flush removes
    assign lq_flushed = top_agu_flush_valid_i && lq_younger(issue.index, top_agu_flush_i.lq_index);
    assign sq_flushed = top_agu_flush_valid_i && sq_younger(issue.index, top_agu_flush_i.sq_index);
    assign fresh_live[pipe] = top_agu_issue_valid_ag_i[pipe]
        && !(fresh_load[pipe] ? lq_flushed : sq_flushed);

    // Eligible when older store addresses are known, or by color
    assign fresh_eligible[pipe] = !fresh_load[pipe] || !sq_agu_oldest_unknown_valid_i
        || !sq_ptr_older(
        sq_agu_oldest_unknown_i, lq_info.sq_boundary
    ) || (mdp_agu_color_enable_i && lq_agu_color_ag_i[pipe].valid &&
          (lq_agu_color_ag_i[pipe].color <= mdp_agu_global_color_i));
    assign fresh_ordered[pipe] = fresh_load[pipe] && stores_known(
        sq_agu_oldest_unknown_valid_i, sq_agu_oldest_unknown_i, lq_info.sq_boundary
    );

    assign fresh_stage[pipe] = '{
            index: issue.index,
            rob_tag: rob_tag,
            size: fresh_opcode[pipe].size,
            is_unsigned: fresh_opcode[pipe].is_unsigned,
            sq_boundary: lq_info.sq_boundary,
            exception: fresh_fault[pipe],
            cause: fresh_cause[pipe],
            vaddr: fresh_vaddr[pipe],
            mask: size_byte_mask(fresh_opcode[pipe].size, fresh_vaddr[pipe][DW_OFFSET_WIDTH-1:0]),
            issue_color: mdp_agu_global_color_i,
            ordered: fresh_ordered[pipe]
        };

    // Park losers with their VA
    assign agu_lq_park_valid_ag_o[pipe] = fresh_live[pipe] && !fresh_fault[pipe]
        && !select_fresh[pipe] && fresh_load[pipe];
    assign agu_sq_park_valid_ag_o[pipe] = fresh_live[pipe] && !fresh_fault[pipe]
        && !select_fresh[pipe] && !fresh_load[pipe];
    assign agu_lq_park_ag_o[pipe] = '{
            index: issue.index,
            addr: fresh_vaddr[pipe][ADDR_WIDTH-1:0],
            addr_fault: 1'b0
        };
    assign agu_sq_park_ag_o[pipe] = agu_lq_park_ag_o[pipe];
  end

  // Drop flushed replay candidates
  assign sq_replay_live = sq_agu_issue_valid_ag_i && !(top_agu_flush_valid_i && !sq_ptr_older(
      sq_agu_issue_ag_i.index, top_agu_flush_i.sq_index
  ));

  assign sq_replay_stage = '{
          index: QUEUE_PTR_WIDTH'(sq_agu_issue_ag_i.index),
          rob_tag: sq_agu_issue_ag_i.info.rob_tag,
          size: sq_agu_issue_ag_i.info.opcode.size,
          is_unsigned: sq_agu_issue_ag_i.info.opcode.is_unsigned,
          sq_boundary: sq_agu_issue_ag_i.index,
          exception: 1'b0,
          cause: CAUSE_STORE_ACCESS,
          vaddr: widen_vaddr(sq_agu_issue_ag_i.addr, translate),
          mask:
          size_byte_mask
          (
              sq_agu_issue_ag_i.info.opcode.size, sq_agu_issue_ag_i.addr[DW_OFFSET_WIDTH-1:0]
          ),
          issue_color: mdp_agu_global_color_i,
          ordered: 1'b0
      };

  for (genvar candidate = 0; candidate < CANDIDATE_COUNT; candidate++) begin : g_lq_replay
    assign lq_replay_live[candidate] = lq_agu_issue_valid_ag_i[candidate]
        && !(top_agu_flush_valid_i && !lq_ptr_older(
        lq_agu_issue_ag_i[candidate].index, top_agu_flush_i.lq_index
    ));

    assign lq_replay_ordered[candidate] = stores_known(
        sq_agu_oldest_unknown_valid_i,
        sq_agu_oldest_unknown_i,
        lq_agu_issue_ag_i[candidate].info.sq_boundary
    );

    assign lq_replay_stage[candidate] = '{
            index: QUEUE_PTR_WIDTH'(lq_agu_issue_ag_i[candidate].index),
            rob_tag: lq_agu_issue_ag_i[candidate].info.rob_tag,
            size: lq_agu_issue_ag_i[candidate].info.opcode.size,
            is_unsigned: lq_agu_issue_ag_i[candidate].info.opcode.is_unsigned,
            sq_boundary: lq_agu_issue_ag_i[candidate].info.sq_boundary,
            exception: 1'b0,
            cause: CAUSE_LOAD_ACCESS,
            vaddr: widen_vaddr(lq_agu_issue_ag_i[candidate].addr, translate),
            mask:
            size_byte_mask
            (
                lq_agu_issue_ag_i[candidate].info.opcode.size,
                lq_agu_issue_ag_i[candidate].addr[DW_OFFSET_WIDTH-1:0]
            ),
            issue_color: mdp_agu_global_color_i,
            ordered: lq_replay_ordered[candidate]
        };
  end

  // Offer a drain only when none is in flight
  assign drain_busy = tag_drain_valid_q || data_drain_valid_q || wb_drain_valid_q;
  assign drain_ready = sb_agu_drain_valid_ag_i && !drain_busy;
  assign drain_first = drain_ready
      && (sb_agu_drain_urgent_ag_i || (drain_wait_count_q == DRAIN_WAIT_LIMIT));

  assign drain_stage = '{
          index: QUEUE_PTR_WIDTH'(sb_agu_drain_ag_i.index),
          rob_tag: '0,
          size: SIZE_DOUBLE,
          is_unsigned: 1'b0,
          sq_boundary: '0,
          exception: 1'b0,
          cause: CAUSE_STORE_ACCESS,
          vaddr: XLEN'({sb_agu_drain_ag_i.line_addr, {LINE_OFFSET_WIDTH{1'b0}}}),
          mask: sb_agu_drain_ag_i.banks,
          issue_color: mdp_agu_global_color_i,
          ordered: 1'b0
      };

  // Arbitrate the pipe slots
  // The range check settles late in AG, so the slots are arbitrated for every pattern of fresh
  // faults and the real faults choose one pattern at the end.
  localparam int unsigned FAULT_PATTERNS = 2 ** PIPE_COUNT;

  logic [PIPE_COUNT-1:0] fault_case;
  logic [PIPE_COUNT-1:0] taken;
  logic [PIPE_COUNT-1:0] fresh_pick;
  logic [PIPE_COUNT-1:0] sq_pick;
  logic [CANDIDATE_COUNT-1:0][PIPE_COUNT-1:0] lq_pick;
  logic drain_pick;
  logic [FAULT_PATTERNS-1:0][PIPE_COUNT-1:0] taken_by_fault;
  logic [FAULT_PATTERNS-1:0][PIPE_COUNT-1:0] fresh_by_fault;
  logic [FAULT_PATTERNS-1:0][PIPE_COUNT-1:0] sq_by_fault;
  logic [FAULT_PATTERNS-1:0][CANDIDATE_COUNT-1:0][PIPE_COUNT-1:0] lq_by_fault;
  logic [FAULT_PATTERNS-1:0] drain_by_fault;

  always_comb begin
    for (int pattern = 0; pattern < FAULT_PATTERNS; pattern++) begin
      fault_case = PIPE_COUNT'(pattern);
      taken = '0;
      fresh_pick = '0;
      sq_pick = '0;
      lq_pick = '0;
      drain_pick = 1'b0;
      store_placed = 1'b0;
      load_placed = 1'b0;

      // Keep faulting fresh operands on their own pipe
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (fresh_live[pipe] && fault_case[pipe]) begin
          fresh_pick[pipe] = 1'b1;
          taken[pipe] = 1'b1;
        end
      end

      // Give an urgent or overdue drain its pipe
      if (drain_first && !taken[DRAIN_PIPE] && !dc_agu_tag_block_ag_i[DRAIN_PIPE]) begin
        drain_pick = 1'b1;
        taken[DRAIN_PIPE] = 1'b1;
      end

      // Place the store replay, on a blocked pipe when one is free, so a load can have the other
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (sq_replay_live && !store_placed && !taken[pipe] && dc_agu_tag_block_ag_i[pipe]) begin
          sq_pick[pipe] = 1'b1;
          store_placed  = 1'b1;
        end
      end
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (sq_replay_live && !store_placed && !taken[pipe]) begin
          sq_pick[pipe] = 1'b1;
          store_placed  = 1'b1;
        end
      end
      taken = taken | sq_pick;

      // Place load replays, oldest first
      for (int candidate = 0; candidate < CANDIDATE_COUNT; candidate++) begin
        load_placed = 1'b0;
        for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
          if (lq_replay_live[candidate] && !load_placed && !taken[pipe]
              && !dc_agu_tag_block_ag_i[pipe]) begin
            lq_pick[candidate][pipe] = 1'b1;
            taken[pipe] = 1'b1;
            load_placed = 1'b1;
          end
        end
      end

      // Start fresh operands on their own pipe
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (fresh_live[pipe] && !fault_case[pipe] && !taken[pipe] && fresh_eligible[pipe]
            && !(fresh_load[pipe] && dc_agu_tag_block_ag_i[pipe])) begin
          fresh_pick[pipe] = 1'b1;
          taken[pipe] = 1'b1;
        end
      end

      // Fill an idle drain pipe with a pending drain
      if (drain_ready && !drain_pick && !taken[DRAIN_PIPE]
          && !dc_agu_tag_block_ag_i[DRAIN_PIPE]) begin
        drain_pick = 1'b1;
        taken[DRAIN_PIPE] = 1'b1;
      end

      taken_by_fault[pattern] = taken;
      fresh_by_fault[pattern] = fresh_pick;
      sq_by_fault[pattern] = sq_pick;
      lq_by_fault[pattern] = lq_pick;
      drain_by_fault[pattern] = drain_pick;
    end
  end

  // Choose the pattern of the real faults
  assign pipe_taken = taken_by_fault[fresh_fault];
  assign select_fresh = fresh_by_fault[fresh_fault];
  assign select_sq = sq_by_fault[fresh_fault];
  assign select_lq = lq_by_fault[fresh_fault];
  assign select_drain = drain_by_fault[fresh_fault];

  // Count slots left idle while a load waits only for its color
  always_comb begin
    agu_mdp_idle_slots_ag_o = '0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      agu_mdp_idle_slots_ag_o = agu_mdp_idle_slots_ag_o +
          IDLE_WIDTH'(lq_agu_color_held_ag_i && !pipe_taken[pipe]);
    end
  end

  // Grant the replay candidates and the drain
  for (genvar candidate = 0; candidate < CANDIDATE_COUNT; candidate++) begin : g_lq_grant
    assign agu_lq_issue_grant_ag_o[candidate] = |select_lq[candidate];
  end
  assign agu_sq_issue_grant_ag_o = |select_sq;
  assign agu_sb_drain_grant_ag_o = select_drain;

  // Count cycles a drain waits without a pipe
  always_comb begin
    drain_wait_count_d = '0;
    if (drain_ready && !select_drain) begin
      drain_wait_count_d = drain_wait_count_q + DRAIN_WAIT_WIDTH'(drain_wait_count_q
                                                                  != DRAIN_WAIT_LIMIT);
    end
  end

  // Steer the winners into the pipes
  // The selects are one-hot per pipe, so the stage is an AND-OR of the candidates rather than a
  // chain of priority muxes. A pipe with no winner keeps the fresh operand as its payload.
  logic [PIPE_COUNT-1:0] select_replay;
  logic [PIPE_COUNT-1:0] select_lq_any;
  logic [PIPE_COUNT-1:0] select_drain_pipe;
  logic [PIPE_COUNT-1:0] keep_fresh;

  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      select_lq_any[pipe] = 1'b0;
      for (int candidate = 0; candidate < CANDIDATE_COUNT; candidate++) begin
        select_lq_any[pipe] |= select_lq[candidate][pipe];
      end
      select_drain_pipe[pipe] = (pipe == DRAIN_PIPE) && select_drain;
      select_replay[pipe] = select_sq[pipe] || select_lq_any[pipe];
      keep_fresh[pipe] = !(select_replay[pipe] || select_drain_pipe[pipe]);

      ag_load[pipe] = (select_fresh[pipe] && fresh_load[pipe]) || select_lq_any[pipe];
      ag_store[pipe] = (select_fresh[pipe] && !fresh_load[pipe]) || select_sq[pipe];

      ag_stage[pipe] = ({$bits(tag_stage_t) {keep_fresh[pipe]}} & fresh_stage[pipe]) |
          ({$bits(tag_stage_t) {select_sq[pipe]}} & sq_replay_stage) |
          ({$bits(tag_stage_t) {select_drain_pipe[pipe]}} & drain_stage);
      for (int candidate = 0; candidate < CANDIDATE_COUNT; candidate++) begin
        ag_stage[pipe] |= {$bits(tag_stage_t) {select_lq[candidate][pipe]}} &
            lq_replay_stage[candidate];
      end
    end
    ag_drain = select_drain;
  end

  // Start tag reads and TLB lookups
  // The valids come from the selects, because only a fresh operand can carry an exception.
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_ag_start
    logic fresh_access;

    assign fresh_access = select_fresh[pipe] && !fresh_fault[pipe];
    assign agu_dc_tag_read_valid_ag_o[pipe] = (fresh_access && fresh_load[pipe])
        || select_lq_any[pipe] || select_drain_pipe[pipe];
    assign agu_dc_tag_read_set_ag_o[pipe] =
        ag_stage[pipe].vaddr[LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH];
    assign agu_tlb_lookup_valid_ag_o[pipe] = fresh_access || select_replay[pipe];
    assign agu_tlb_lookup_addr_ag_o[pipe] = ag_stage[pipe].vaddr[ADDR_WIDTH-1:0];
    assign agu_tlb_lookup_store_ag_o[pipe] = ag_store[pipe];
  end

  // AG to TAG
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_load_valid_q   <= '0;
      tag_store_valid_q  <= '0;
      tag_drain_valid_q  <= 1'b0;
      drain_wait_count_q <= '0;
    end else begin
      tag_load_valid_q   <= ag_load;
      tag_store_valid_q  <= ag_store;
      tag_drain_valid_q  <= ag_drain;
      drain_wait_count_q <= drain_wait_count_d;
    end
  end

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_tag_payload
    logic enable;

    assign enable = ag_load[pipe] || ag_store[pipe] || ((pipe == DRAIN_PIPE) && ag_drain);

    always_ff @(posedge clk_i) begin
      if (enable) begin
        tag_q[pipe] <= ag_stage[pipe];
      end
    end
  end

  // TAG stage

  logic [PIPE_COUNT-1:0] tag_load_live;
  logic [PIPE_COUNT-1:0] tag_store_live;
  logic [PIPE_COUNT-1:0] tag_drain;
  logic [PIPE_COUNT-1:0] tag_translated;
  logic [PIPE_COUNT-1:0] tag_access;
  paddr_t [PIPE_COUNT-1:0] tag_paddr;
  data_stage_t [PIPE_COUNT-1:0] tag_next;

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_tag
    dc_lookup_t lookup;
    logic owned;
    logic store_race;

    assign lookup = dc_agu_lookup_tag_i[pipe];
    assign owned = lookup.hit && state_owned(lookup.state);

    // Drop operations the flush removes
    assign tag_load_live[pipe] = tag_load_valid_q[pipe] && !(top_agu_flush_valid_i && lq_younger(
        tag_q[pipe].index, top_agu_flush_i.lq_index
    ));
    assign tag_store_live[pipe] = tag_store_valid_q[pipe] && !(top_agu_flush_valid_i && sq_younger(
        tag_q[pipe].index, top_agu_flush_i.sq_index
    ));
    assign tag_drain[pipe] = (pipe == DRAIN_PIPE) && tag_drain_valid_q;

    // Take the physical address from the TLB or from the drain line
    assign tag_translated[pipe] = (tag_load_valid_q[pipe] || tag_store_valid_q[pipe])
        && !tag_q[pipe].exception;
    assign tag_paddr[pipe] = tag_drain[pipe] ? tag_q[pipe].vaddr[PADDR_WIDTH-1:0]
                                             : tlb_agu_paddr_tag_i[pipe];
    assign agu_dc_lookup_tag_tag_o[pipe] = tag_paddr[pipe][PADDR_WIDTH-1:PAGE_OFFSET_WIDTH];

    assign tag_access[pipe] = tag_load_live[pipe] && !tag_q[pipe].exception
        && !tlb_agu_fault_tag_i[pipe] && !tlb_agu_miss_tag_i[pipe];

    // Request the bank
    assign agu_dc_bank_req_valid_tag_o[pipe] = (tag_access[pipe] && lookup.hit)
        || (tag_drain[pipe] && owned);
    assign agu_dc_bank_req_tag_o[pipe] = '{
            banks:
            tag_drain[pipe]
            ?
            tag_q[pipe].mask
            :
            BANK_COUNT
            '(
            1
            ) <<
            tag_paddr[pipe][DW_OFFSET_WIDTH+:BANK_INDEX_WIDTH],
            set: tag_paddr[pipe][LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH],
            way: lookup.way,
            drain: tag_drain[pipe]
        };

    // Send the forwarding lookup
    assign agu_fwd_valid_tag_o[pipe] = tag_access[pipe];
    assign agu_fwd_tag_o[pipe] = '{
            sq_boundary: tag_q[pipe].sq_boundary,
            paddr: tag_paddr[pipe],
            byte_mask: tag_q[pipe].mask
        };

    // A store address written back in this cycle is not yet seen by forwarding, and its retire
    // check may run before this load performs, so the load retries instead.
    always_comb begin
      store_race = 1'b0;
      for (int other = 0; other < PIPE_COUNT; other++) begin
        if (wb_store_valid_q[other] && wb_q[other].done && sq_ptr_older(
                sq_ptr_t'(wb_q[other].index), tag_q[pipe].sq_boundary
            ) && (wb_q[other].paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH] ==
                  tag_paddr[pipe][PADDR_WIDTH-1:DW_OFFSET_WIDTH]) &&
                ((wb_q[other].mask & tag_q[pipe].mask) != '0)) begin
          store_race = 1'b1;
        end
      end
    end

    assign tag_next[pipe] = '{
            index: tag_q[pipe].index,
            rob_tag: tag_q[pipe].rob_tag,
            size: tag_q[pipe].size,
            is_unsigned: tag_q[pipe].is_unsigned,
            exception:
            tag_q[pipe].exception
            || (
            tag_translated[pipe] && tlb_agu_fault_tag_i[pipe]
            ),
            cause:
            tag_q[pipe].exception
            ?
            tag_q[pipe].cause
            : (
            tag_store_valid_q[pipe] ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE
            ),
            walk_wait:
            tag_translated[pipe]
            && !
            tlb_agu_fault_tag_i[pipe]
            &&
            tlb_agu_miss_tag_i[pipe],
            vaddr: tag_q[pipe].vaddr,
            ppn: tag_paddr[pipe][PADDR_WIDTH-1:PAGE_OFFSET_WIDTH],
            mask: tag_q[pipe].mask,
            lookup: lookup,
            bank_grant: agu_dc_bank_req_valid_tag_o[pipe] && dc_agu_bank_grant_tag_i[pipe],
            store_race: store_race,
            marked: rchk_agu_line_mark_i[pipe][MARK_TAG],
            issue_color: tag_q[pipe].issue_color,
            ordered: tag_q[pipe].ordered
        };
  end

  // TAG to DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_load_valid_q  <= '0;
      data_store_valid_q <= '0;
      data_drain_valid_q <= 1'b0;
    end else begin
      data_load_valid_q  <= tag_load_live;
      data_store_valid_q <= tag_store_live;
      data_drain_valid_q <= tag_drain_valid_q;
    end
  end

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_data_payload
    always_ff @(posedge clk_i) begin
      if (tag_load_live[pipe] || tag_store_live[pipe] || tag_drain[pipe]) begin
        data_q[pipe] <= tag_next[pipe];
      end
    end
  end

  // DATA stage

  logic [PIPE_COUNT-1:0] data_load_live;
  logic [PIPE_COUNT-1:0] data_store_live;
  logic [PIPE_COUNT-1:0] data_drain;
  logic [PIPE_COUNT-1:0] data_port_valid;
  wb_stage_t [PIPE_COUNT-1:0] data_next;

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_data
    data_stage_t stage;
    paddr_t paddr;
    logic exception;
    exc_cause_e cause;
    logic done;
    logic miss;
    wait_t wait_on;
    data_t value;
    fwd_resp_t sq_answer;

    assign stage = data_q[pipe];
    assign paddr = {stage.ppn, stage.vaddr[PAGE_OFFSET_WIDTH-1:0]};

    // Drop operations the flush removes
    assign data_load_live[pipe] = data_load_valid_q[pipe] && !(top_agu_flush_valid_i && lq_younger(
        stage.index, top_agu_flush_i.lq_index
    ));
    assign data_store_live[pipe] = data_store_valid_q[pipe]
        && !(top_agu_flush_valid_i && sq_younger(
        stage.index, top_agu_flush_i.sq_index
    ));
    assign data_drain[pipe] = (pipe == DRAIN_PIPE) && data_drain_valid_q;

    // Retry a load that met a store address in flight
    always_comb begin
      sq_answer = sq_agu_fwd_data_i[pipe];
      if (stage.store_race) begin
        sq_answer.overlap = 1'b1;
        sq_answer.hit = 1'b0;
        sq_answer.wait_on = '{kind: WAIT_RETRY, id: '0};
      end
    end

    rdl_agu_outcome u_outcome (
        .drain_i(data_drain[pipe]),
        .store_i(data_store_valid_q[pipe]),
        .exception_i(stage.exception),
        .cause_i(stage.cause),
        .walk_wait_i(stage.walk_wait),
        .offset_i(paddr[DW_OFFSET_WIDTH-1:0]),
        .size_i(stage.size),
        .is_unsigned_i(stage.is_unsigned),
        .hit_i(stage.lookup.hit),
        .state_i(stage.lookup.state),
        .bank_grant_i(stage.bank_grant),
        .pmp_fault_i(tlb_agu_pmp_fault_data_i[pipe]),
        .bank_data_i(dc_agu_read_data_i[pipe]),
        .sq_answer_i(sq_answer),
        .sb_answer_i(sb_agu_fwd_data_i[pipe]),
        .mshr_answer_i(mshr_agu_resp_data_i[pipe]),
        .exception_o(exception),
        .cause_o(cause),
        .done_o(done),
        .miss_o(miss),
        .wait_on_o(wait_on),
        .value_o(value)
    );

    // Request an MSHR on a miss
    assign agu_mshr_req_valid_data_o[pipe] = miss && (data_load_live[pipe] || data_drain[pipe]);
    assign agu_mshr_req_data_o[pipe] = '{
            line_addr: paddr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH],
            want_m: data_drain[pipe],
            holds_shared: data_drain[pipe] && stage.lookup.hit && (stage.lookup.state == MESI_S),
            shared_way: stage.lookup.way
        };

    assign data_port_valid[pipe] = (data_load_live[pipe] || data_store_live[pipe])
        && (done || exception);

    assign data_next[pipe] = '{
            index: stage.index,
            rob_tag: stage.rob_tag,
            done: done,
            exception: exception,
            cause: cause,
            wait_on: wait_on,
            paddr: paddr,
            mask: stage.mask,
            way: stage.lookup.way,
            data: exception ? stage.vaddr : (data_store_valid_q[pipe] ? '0 : value),
            marked: stage.marked || rchk_agu_line_mark_i[pipe][MARK_DATA],
            issue_color: stage.issue_color,
            ordered: stage.ordered
        };
  end

  // Take the store buffer writeback on a pipe with nothing in DATA, pipe 1 first
  logic [PIPE_COUNT-1:0] sb_wb_take;
  wb_stage_t sb_wb_stage;

  always_comb begin
    sb_wb_take = '0;
    for (int pipe = PIPE_COUNT - 1; pipe >= 0; pipe--) begin
      if (sb_agu_wb_valid_i && (sb_wb_take == '0) && !data_load_valid_q[pipe]
          && !data_store_valid_q[pipe] && !data_drain[pipe]) begin
        sb_wb_take[pipe] = 1'b1;
      end
    end
    sb_wb_stage = '0;
    sb_wb_stage.rob_tag = sb_agu_wb_i.rob_tag;
    sb_wb_stage.exception = sb_agu_wb_i.exception;
    sb_wb_stage.cause = sb_agu_wb_i.cause;
    sb_wb_stage.data = sb_agu_wb_i.data;
  end

  assign agu_sb_wb_ready_o = |sb_wb_take;

  // DATA to WB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_load_valid_q  <= '0;
      wb_store_valid_q <= '0;
      wb_drain_valid_q <= 1'b0;
      wb_port_valid_q  <= '0;
    end else begin
      wb_load_valid_q  <= data_load_live;
      wb_store_valid_q <= data_store_live;
      wb_drain_valid_q <= data_drain_valid_q;
      wb_port_valid_q  <= data_port_valid | sb_wb_take;
    end
  end

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_wb_payload
    always_ff @(posedge clk_i) begin
      if (data_load_live[pipe] || data_store_live[pipe] || data_drain[pipe]) begin
        wb_q[pipe] <= data_next[pipe];
      end else if (sb_wb_take[pipe]) begin
        wb_q[pipe] <= sb_wb_stage;
      end
    end
  end

  // WB stage

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_wb
    data_t lanes;

    // Return the load bytes to their lanes
    assign lanes = (wb_q[pipe].data << {wb_q[pipe].paddr[DW_OFFSET_WIDTH-1:0], 3'b000}) & expand_mask(
        wb_q[pipe].mask
    );

    assign agu_lq_result_valid_wb_o[pipe] = wb_load_valid_q[pipe];
    assign agu_lq_result_wb_o[pipe] = '{
            index: lq_ptr_t'(wb_q[pipe].index),
            performed: wb_q[pipe].done,
            exception: wb_q[pipe].exception,
            wait_on: wb_q[pipe].wait_on,
            addr: ADDR_WIDTH'(wb_q[pipe].paddr),
            byte_mask: wb_q[pipe].mask,
            lanes: lanes,
            marked: wb_q[pipe].marked || rchk_agu_line_mark_i[pipe][MARK_WB],
            issue_color: wb_q[pipe].issue_color,
            ordered: wb_q[pipe].ordered
        };

    assign agu_sq_result_valid_wb_o[pipe] = wb_store_valid_q[pipe];
    assign agu_sq_result_wb_o[pipe] = '{
            index: sq_ptr_t'(wb_q[pipe].index),
            done: wb_q[pipe].done,
            exception: wb_q[pipe].exception,
            wait_on: wb_q[pipe].wait_on,
            addr: ADDR_WIDTH'(wb_q[pipe].paddr),
            byte_mask: wb_q[pipe].mask
        };

    assign agu_top_wb_valid_o[pipe] = wb_port_valid_q[pipe];
    assign agu_top_wb_o[pipe] = '{
            rob_tag: wb_q[pipe].rob_tag,
            exception: wb_q[pipe].exception,
            cause: wb_q[pipe].cause,
            data: wb_q[pipe].data
        };
  end

  // Offer the line of each load in TAG, DATA and WB for marking
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_mark
    assign agu_rchk_line_valid_o[pipe][MARK_TAG] = tag_access[pipe];
    assign agu_rchk_line_o[pipe][MARK_TAG] = tag_paddr[pipe][PADDR_WIDTH-1:LINE_OFFSET_WIDTH];
    assign agu_rchk_line_valid_o[pipe][MARK_DATA] = data_load_valid_q[pipe];
    assign agu_rchk_line_o[pipe][MARK_DATA] = {
      data_q[pipe].ppn, data_q[pipe].vaddr[PAGE_OFFSET_WIDTH-1:LINE_OFFSET_WIDTH]
    };
    assign agu_rchk_line_valid_o[pipe][MARK_WB] = wb_load_valid_q[pipe];
    assign agu_rchk_line_o[pipe][MARK_WB] = wb_q[pipe].paddr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH];
  end

  // Report the drain and write its banks
  assign agu_sb_drain_result_valid_wb_o = wb_drain_valid_q;
  assign agu_sb_drain_result_wb_o = '{
          index: sb_index_t'(wb_q[DRAIN_PIPE].index),
          done: wb_q[DRAIN_PIPE].done,
          wait_on: wb_q[DRAIN_PIPE].wait_on
      };
  assign agu_dc_drain_write_valid_wb_o = wb_drain_valid_q && wb_q[DRAIN_PIPE].done;
  assign agu_dc_drain_write_wb_o = '{
          set: wb_q[DRAIN_PIPE].paddr[LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH],
          way: wb_q[DRAIN_PIPE].way,
          banks: wb_q[DRAIN_PIPE].mask
      };

  // Inputs this release does not use
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{
          top_agu_xlate_ctx_i.asid,
          top_agu_xlate_ctx_i.sum,
          top_agu_xlate_ctx_i.mxr,
          lq_agu_issue_ag_i,
          sq_agu_issue_ag_i
      };

endmodule
