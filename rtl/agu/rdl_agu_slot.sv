// Address pipe slot arbitration

module rdl_agu_slot
  import rdl_pkg::*;
  import rdl_agu_pkg::*;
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

    // Load pipe enable from rdl_lsuctl
    input logic top_agu_load_pipe_enable_i,

    // Load queue
    output lq_ptr_t [PIPE_COUNT-1:0] agu_lq_info_index_ag_o,
    input lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag_i,
    input logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag_i,
    input lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag_i,
    output logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag_o,
    output logic [PIPE_COUNT-1:0] agu_lq_park_valid_ag_o,
    output park_t [PIPE_COUNT-1:0] agu_lq_park_ag_o,

    // Color eligibility and port monitor
    input entry_color_t [PIPE_COUNT-1:0] lq_agu_color_ag_i,
    input logic lq_agu_color_held_ag_i,
    input logic mdp_agu_color_enable_i,
    input color_t mdp_agu_global_color_i,
    output logic [IDLE_WIDTH-1:0] agu_mdp_idle_slots_ag_o,

    // Store queue
    output sq_ptr_t [PIPE_COUNT-1:0] agu_sq_info_index_ag_o,
    input sq_info_t [PIPE_COUNT-1:0] sq_agu_info_ag_i,
    input logic sq_agu_issue_valid_ag_i,
    input sq_issue_t sq_agu_issue_ag_i,
    output logic agu_sq_issue_grant_ag_o,
    output logic [PIPE_COUNT-1:0] agu_sq_park_valid_ag_o,
    output park_t [PIPE_COUNT-1:0] agu_sq_park_ag_o,
    input logic sq_agu_oldest_unknown_valid_i,
    input sq_ptr_t sq_agu_oldest_unknown_i,

    // Barriers to younger operations
    input logic lq_agu_load_barrier_valid_i,
    input lq_ptr_t lq_agu_load_barrier_i,
    input logic lq_agu_sfence_valid_i,
    input lq_ptr_t lq_agu_sfence_lq_i,
    input sq_ptr_t lq_agu_sfence_sq_i,
    input logic sb_agu_fence_active_i,

    // Store buffer drain
    input logic sb_agu_drain_valid_ag_i,
    input logic sb_agu_drain_urgent_ag_i,
    input sb_drain_req_t sb_agu_drain_ag_i,
    output logic agu_sb_drain_grant_ag_o,
    input logic drain_busy_i,

    // Tag reads and TLB lookups
    input logic [PIPE_COUNT-1:0] dc_agu_tag_block_ag_i,
    output logic [PIPE_COUNT-1:0] agu_dc_tag_read_valid_ag_o,
    output set_index_t [PIPE_COUNT-1:0] agu_dc_tag_read_set_ag_o,
    output logic [PIPE_COUNT-1:0] agu_tlb_lookup_valid_ag_o,
    output addr_t [PIPE_COUNT-1:0] agu_tlb_lookup_addr_ag_o,
    output logic [PIPE_COUNT-1:0] agu_tlb_lookup_store_ag_o,
    output logic [PIPE_COUNT-1:0] agu_tlb_lookup_physical_ag_o,

    // Winners entering TAG
    output logic [PIPE_COUNT-1:0] ag_load_o,
    output logic [PIPE_COUNT-1:0] ag_second_part_o,
    output logic [ADDR_PIPE_COUNT-1:0] ag_store_o,
    output logic ag_drain_o,
    output tag_stage_t [PIPE_COUNT-1:0] ag_stage_o
);

  localparam int unsigned DRAIN_WAIT_WIDTH = 3;
  localparam logic [DRAIN_WAIT_WIDTH-1:0] DRAIN_WAIT_LIMIT = 3'd7;

  logic [DRAIN_WAIT_WIDTH-1:0] drain_wait_count_q;
  logic [DRAIN_WAIT_WIDTH-1:0] drain_wait_count_d;

  // Second part of a split access, placed on its pipe in the next cycle
  logic [PIPE_COUNT-1:0] second_valid_q;
  logic [ADDR_PIPE_COUNT-1:0] second_store_q;
  logic [PIPE_COUNT-1:0] second_store;
  tag_stage_t [PIPE_COUNT-1:0] second_q;
  logic [PIPE_COUNT-1:0] second_live;
  tag_stage_t [PIPE_COUNT-1:0] second_stage;

  logic translate;
  logic sv48;

  logic [PIPE_COUNT-1:0] fresh_load;
  logic [PIPE_COUNT-1:0] fresh_accepted;
  logic [PIPE_COUNT-1:0] fresh_live;
  logic [PIPE_COUNT-1:0] fresh_fault;
  logic [PIPE_COUNT-1:0] fresh_eligible;
  logic [PIPE_COUNT-1:0] fresh_ordered;
  logic [PIPE_COUNT-1:0] fresh_split;
  logic [PIPE_COUNT-1:0] fresh_atomic;
  logic [PIPE_COUNT-1:0] fresh_store_class;
  logic [PIPE_COUNT-1:0] fresh_sfence;
  logic [PIPE_COUNT-1:0] fresh_addr_fault;
  logic [PIPE_COUNT-1:0] fresh_range_fault;
  logic [PIPE_COUNT-1:0] fresh_held;
  logic [PIPE_COUNT-1:0] park_lq;
  logic [PIPE_COUNT-1:0] park_sq;
  park_t [PIPE_COUNT-1:0] park;
  data_t [PIPE_COUNT-1:0] fresh_vaddr;
  exc_cause_e [PIPE_COUNT-1:0] fresh_cause;
  mem_opcode_t [PIPE_COUNT-1:0] fresh_opcode;
  tag_stage_t [PIPE_COUNT-1:0] fresh_stage;

  logic sq_replay_live;
  data_t sq_replay_vaddr;
  tag_stage_t sq_replay_stage;
  logic [CANDIDATE_COUNT-1:0] lq_replay_live;
  logic [CANDIDATE_COUNT-1:0] lq_replay_plain;
  logic [CANDIDATE_COUNT-1:0] lq_replay_ordered;
  logic [CANDIDATE_COUNT-1:0] lq_replay_sfence;
  logic [CANDIDATE_COUNT-1:0] lq_replay_fault;
  data_t [CANDIDATE_COUNT-1:0] lq_replay_vaddr;
  tag_stage_t [CANDIDATE_COUNT-1:0] lq_replay_stage;

  logic drain_ready;
  logic drain_first;
  tag_stage_t drain_stage;

  logic [PIPE_COUNT-1:0] pipe_open;
  logic [PIPE_COUNT-1:0] pipe_entered;
  logic [PIPE_COUNT-1:0] select_fresh;
  logic [PIPE_COUNT-1:0] select_sq;
  logic [CANDIDATE_COUNT-1:0][PIPE_COUNT-1:0] select_lq;
  logic select_drain;
  logic [PIPE_COUNT-1:0] select_second;
  logic store_placed;
  logic load_placed;

  logic [PIPE_COUNT-1:0] ag_load;
  logic [PIPE_COUNT-1:0] ag_store;
  logic ag_drain;
  logic [PIPE_COUNT-1:0] ag_drain_pipe;
  tag_stage_t [PIPE_COUNT-1:0] ag_stage;

  // Decode the translation context
  assign translate = (top_agu_xlate_ctx_i.priv != PRIV_MACHINE)
      && (top_agu_xlate_ctx_i.mode != SATP_BARE);
  assign sv48 = top_agu_xlate_ctx_i.mode == SATP_SV48;

  // Open the address pipes always and the load pipe by its enable
  // A second part follows its first part whatever the enable, because that load is already in
  // the pipe.
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_open
    if (pipe < ADDR_PIPE_COUNT) begin : g_address
      assign pipe_open[pipe] = 1'b1;
    end else begin : g_load
      assign pipe_open[pipe] = top_agu_load_pipe_enable_i;
    end
  end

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

    // Take any operation on slots 0 and 1, and plain loads only on the load pipe's slot
    // Anything else on the load slot is a protocol error of the core. It is ignored, neither
    // started nor parked, and reads no SQ entry.
    if (pipe < ADDR_PIPE_COUNT) begin : g_address_slot
      assign agu_sq_info_index_ag_o[pipe] = sq_ptr_t'(issue.index);
      assign fresh_load[pipe] = issue.target == QUEUE_LQ;
      assign fresh_accepted[pipe] = 1'b1;
      assign fresh_opcode[pipe] = fresh_load[pipe] ? lq_info.opcode : sq_info.opcode;
      assign rob_tag = fresh_load[pipe] ? lq_info.rob_tag : sq_info.rob_tag;
    end else begin : g_load_slot
      assign agu_sq_info_index_ag_o[pipe] = '0;
      assign fresh_load[pipe] = 1'b1;
      assign fresh_accepted[pipe] = (issue.target == QUEUE_LQ) && (lq_info.opcode.op == MEM_LOAD);
      assign fresh_opcode[pipe] = lq_info.opcode;
      assign rob_tag = lq_info.rob_tag;
    end
    assign fresh_atomic[pipe] = fresh_load[pipe]
        && (fresh_opcode[pipe].op inside {MEM_LR, MEM_SC, MEM_AMO});
    assign fresh_store_class[pipe] = !fresh_load[pipe]
        || (fresh_opcode[pipe].op inside {MEM_SC, MEM_AMO});
    assign fresh_sfence[pipe] = fresh_load[pipe] && (fresh_opcode[pipe].op == MEM_SFENCE);

    rdl_agu_addr u_addr (
        .base_i(issue.base),
        .offset_i(issue.offset),
        .size_i(fresh_opcode[pipe].size),
        .store_i(!fresh_load[pipe]),
        .atomic_i(fresh_atomic[pipe]),
        .atomic_store_i(fresh_opcode[pipe].op != MEM_LR),
        .translate_i(translate),
        .sv48_i(sv48),
        .vaddr_o(fresh_vaddr[pipe]),
        .exception_o(fresh_addr_fault[pipe]),
        .range_fault_o(fresh_range_fault[pipe]),
        .cause_o(fresh_cause[pipe]),
        .split_o(fresh_split[pipe])
    );

    // Take the rs1 of SFENCE.VMA whole, because it is not an access
    assign fresh_fault[pipe] = fresh_addr_fault[pipe] && !fresh_sfence[pipe] && !fresh_held[pipe];

    // Drop operands the flush removes
    assign lq_flushed = top_agu_flush_valid_i && lq_younger(issue.index, top_agu_flush_i.lq_index);
    assign sq_flushed = top_agu_flush_valid_i && sq_younger(issue.index, top_agu_flush_i.sq_index);
    assign fresh_live[pipe] = top_agu_issue_valid_ag_i[pipe] && fresh_accepted[pipe]
        && !(fresh_load[pipe] ? lq_flushed : sq_flushed);

    // Hold what is younger than a barrier, loads behind either kind and the rest behind an
    // SFENCE.VMA, and everything while a committed barrier waits
    always_comb begin
      if (!fresh_load[pipe]) begin
        fresh_held[pipe] = lq_agu_sfence_valid_i &&
            sq_ptr_older(lq_agu_sfence_sq_i, sq_ptr_t'(issue.index));
      end else if (fresh_atomic[pipe]) begin
        fresh_held[pipe] = lq_agu_sfence_valid_i &&
            lq_ptr_older(lq_agu_sfence_lq_i, lq_ptr_t'(issue.index));
      end else begin
        fresh_held[pipe] = lq_agu_load_barrier_valid_i &&
            lq_ptr_older(lq_agu_load_barrier_i, lq_ptr_t'(issue.index));
      end
      fresh_held[pipe] = fresh_held[pipe] || sb_agu_fence_active_i;
    end

    // Eligible when older store addresses are known, or by color
    // An atomic only translates, so it does not wait for older stores.
    assign fresh_eligible[pipe] = !fresh_held[pipe] && (!fresh_load[pipe] || fresh_atomic[pipe]
        || !sq_agu_oldest_unknown_valid_i || !sq_ptr_older(
        sq_agu_oldest_unknown_i, lq_info.sq_boundary
    ) || (mdp_agu_color_enable_i && lq_agu_color_ag_i[pipe].valid &&
          (lq_agu_color_ag_i[pipe].color <= mdp_agu_global_color_i)));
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
            ordered: fresh_ordered[pipe],
            atomic: fresh_atomic[pipe],
            split: '{
                valid: fresh_split[pipe] && !fresh_fault[pipe] && !fresh_sfence[pipe],
                part: 1'b0,
                offset: fresh_vaddr[pipe][DW_OFFSET_WIDTH-1:0]
            },
            physical: 1'b0,
            store_class: fresh_store_class[pipe],
            address_only: fresh_sfence[pipe]
        };

    // Park losers with their VA
    // A faulting operand on the closed load pipe is parked with its fault, as behind a barrier.
    // The fault flag marks an address out of range only. A misaligned atomic is found again from
    // its opcode and offset when it replays.
    assign park_lq[pipe] = fresh_live[pipe] && !select_fresh[pipe] && fresh_load[pipe];
    assign park[pipe] = '{
            index: issue.index,
            addr: fresh_vaddr[pipe][ADDR_WIDTH-1:0],
            addr_fault: fresh_range_fault[pipe] && !fresh_sfence[pipe]
        };

    if (pipe < ADDR_PIPE_COUNT) begin : g_address_park
      assign park_sq[pipe] = fresh_live[pipe] && !select_fresh[pipe] && !fresh_load[pipe];
      assign agu_sq_park_ag_o[pipe] = park[pipe];
    end else begin : g_load_park
      assign park_sq[pipe] = 1'b0;
      assign agu_sq_park_ag_o[pipe] = '0;
    end
  end

  assign agu_lq_park_valid_ag_o = park_lq;
  assign agu_sq_park_valid_ag_o = park_sq;
  assign agu_lq_park_ag_o = park;

  // Find a misaligned atomic again from its entry
  function automatic logic parked_misaligned(mem_op_e op, mem_size_e size,
                                             logic [DW_OFFSET_WIDTH-1:0] offset);
    logic unaligned;
    case (size)
      SIZE_BYTE: unaligned = 1'b0;
      SIZE_HALF: unaligned = offset[0];
      SIZE_WORD: unaligned = |offset[1:0];
      default:   unaligned = |offset;
    endcase
    return (op inside {MEM_LR, MEM_SC, MEM_AMO}) && unaligned;
  endfunction

  // Cause of a fault parked behind a barrier, ranked as in the address checks
  function automatic exc_cause_e parked_cause(mem_op_e op, mem_size_e size,
                                              logic [DW_OFFSET_WIDTH-1:0] offset, logic store,
                                              logic translated);
    logic store_class;
    store_class = store || (op inside {MEM_SC, MEM_AMO});
    if (!store && parked_misaligned(op, size, offset)) begin
      return store_class ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
    end
    if (translated) begin
      return store_class ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
    end
    return store_class ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
  endfunction

  // Drop flushed replay candidates, and hold a store address behind an SFENCE.VMA
  assign sq_replay_live = sq_agu_issue_valid_ag_i && !(top_agu_flush_valid_i && !sq_ptr_older(
      sq_agu_issue_ag_i.index, top_agu_flush_i.sq_index
  )) && !sb_agu_fence_active_i && !(lq_agu_sfence_valid_i && sq_ptr_older(
      lq_agu_sfence_sq_i, sq_agu_issue_ag_i.index
  ));

  // Rebuild the VA kept in the entry, or report it out of range
  assign sq_replay_vaddr = sq_agu_issue_ag_i.addr_fault ?
      range_fault_vaddr(sq_agu_issue_ag_i.addr, translate) :
      widen_vaddr(sq_agu_issue_ag_i.addr, translate);

  assign sq_replay_stage = '{
          index: QUEUE_PTR_WIDTH'(sq_agu_issue_ag_i.index),
          rob_tag: sq_agu_issue_ag_i.info.rob_tag,
          size: sq_agu_issue_ag_i.info.opcode.size,
          is_unsigned: sq_agu_issue_ag_i.info.opcode.is_unsigned,
          sq_boundary: sq_agu_issue_ag_i.index,
          exception: sq_agu_issue_ag_i.addr_fault,
          cause:
          parked_cause
          (
              sq_agu_issue_ag_i.info.opcode.op,
              sq_agu_issue_ag_i.info.opcode.size,
              sq_agu_issue_ag_i.addr[DW_OFFSET_WIDTH-1:0],
              1'b1,
              translate
          ),
          vaddr: sq_replay_vaddr,
          mask:
          size_byte_mask
          (
              sq_agu_issue_ag_i.info.opcode.size, sq_agu_issue_ag_i.addr[DW_OFFSET_WIDTH-1:0]
          ),
          issue_color: mdp_agu_global_color_i,
          ordered: 1'b0,
          atomic: 1'b0,
          split: '{
              valid:
              !sq_agu_issue_ag_i.addr_fault && !size_fits_dw(
                  sq_agu_issue_ag_i.info.opcode.size, sq_agu_issue_ag_i.addr[DW_OFFSET_WIDTH-1:0]
              ),
              part: 1'b0,
              offset: sq_agu_issue_ag_i.addr[DW_OFFSET_WIDTH-1:0]
          },
          physical: sq_agu_issue_ag_i.translated,
          store_class: 1'b1,
          address_only: 1'b0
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

    assign lq_replay_sfence[candidate] = lq_agu_issue_ag_i[candidate].info.opcode.op == MEM_SFENCE;
    assign lq_replay_plain[candidate] = lq_agu_issue_ag_i[candidate].info.opcode.op == MEM_LOAD;
    assign lq_replay_fault[candidate] = lq_agu_issue_ag_i[candidate].addr_fault || parked_misaligned(
        lq_agu_issue_ag_i[candidate].info.opcode.op,
        lq_agu_issue_ag_i[candidate].info.opcode.size,
        lq_agu_issue_ag_i[candidate].addr[DW_OFFSET_WIDTH-1:0]
    );
    assign lq_replay_vaddr[candidate] = lq_agu_issue_ag_i[candidate].addr_fault ?
        range_fault_vaddr(lq_agu_issue_ag_i[candidate].addr, translate) :
        widen_vaddr(lq_agu_issue_ag_i[candidate].addr, translate);

    assign lq_replay_stage[candidate] = '{
            index: QUEUE_PTR_WIDTH'(lq_agu_issue_ag_i[candidate].index),
            rob_tag: lq_agu_issue_ag_i[candidate].info.rob_tag,
            size: lq_agu_issue_ag_i[candidate].info.opcode.size,
            is_unsigned: lq_agu_issue_ag_i[candidate].info.opcode.is_unsigned,
            sq_boundary: lq_agu_issue_ag_i[candidate].info.sq_boundary,
            exception: lq_replay_fault[candidate],
            cause:
            parked_cause
            (
                lq_agu_issue_ag_i[candidate].info.opcode.op,
                lq_agu_issue_ag_i[candidate].info.opcode.size,
                lq_agu_issue_ag_i[candidate].addr[DW_OFFSET_WIDTH-1:0],
                1'b0,
                translate
            ),
            vaddr: lq_replay_vaddr[candidate],
            mask:
            lq_agu_issue_ag_i[candidate].part.second
            ? second_part_mask
            (
                lq_agu_issue_ag_i[candidate].info.opcode.size,
                lq_agu_issue_ag_i[candidate].addr[DW_OFFSET_WIDTH-1:0]
            ) : size_byte_mask
            (
                lq_agu_issue_ag_i[candidate].info.opcode.size,
                lq_agu_issue_ag_i[candidate].addr[DW_OFFSET_WIDTH-1:0]
            ),
            issue_color: mdp_agu_global_color_i,
            ordered: lq_replay_ordered[candidate],
            atomic: lq_agu_issue_ag_i[candidate].info.opcode.op inside {MEM_LR, MEM_SC, MEM_AMO},
            split: '{
                valid:
                !
                lq_replay_sfence[candidate]
                && !
                lq_replay_fault[candidate]
                && !
                size_fits_dw
                (
                    lq_agu_issue_ag_i[candidate].info.opcode.size,
                    lq_agu_issue_ag_i[candidate].addr[DW_OFFSET_WIDTH-1:0]
                )
                && !
                lq_agu_issue_ag_i[candidate].part.valid
                || lq_agu_issue_ag_i[candidate].part.second,
                part: lq_agu_issue_ag_i[candidate].part.second,
                offset: lq_agu_issue_ag_i[candidate].addr[DW_OFFSET_WIDTH-1:0]
            },
            physical: lq_agu_issue_ag_i[candidate].translated,
            store_class: lq_agu_issue_ag_i[candidate].info.opcode.op inside {MEM_SC, MEM_AMO},
            address_only: lq_replay_sfence[candidate]
        };
  end

  // Offer a drain only when none is in flight
  assign drain_ready = sb_agu_drain_valid_ag_i && !drain_busy_i;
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
          ordered: 1'b0,
          atomic: 1'b0,
          split: '0,
          physical: 1'b1,
          store_class: 1'b1,
          address_only: 1'b0
      };

  // Arbitrate the pipe slots without the fresh faults
  logic [PIPE_COUNT-1:0] taken;
  logic [PIPE_COUNT-1:0] fresh_pick;
  logic [PIPE_COUNT-1:0] sq_pick;
  logic [CANDIDATE_COUNT-1:0][PIPE_COUNT-1:0] lq_pick;
  logic drain_pick;
  logic [PIPE_COUNT-1:0] second_pick;

  always_comb begin
    taken = '0;
    fresh_pick = '0;
    sq_pick = '0;
    lq_pick = '0;
    drain_pick = 1'b0;
    second_pick = '0;
    store_placed = 1'b0;
    load_placed = 1'b0;

    // Give an urgent or overdue drain its pipe
    if (drain_first && !taken[DRAIN_PIPE] && !dc_agu_tag_block_ag_i[DRAIN_PIPE]) begin
      drain_pick = 1'b1;
      taken[DRAIN_PIPE] = 1'b1;
    end

    // Reserve each pipe for the second part of a split access
    // A second part that finds the tag port blocked is dropped, and the first part then ends as
    // a retry. A store reads no tags, so a blocked port does not drop it.
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (second_live[pipe] && !taken[pipe]) begin
        second_pick[pipe] = !dc_agu_tag_block_ag_i[pipe] || second_store[pipe];
        taken[pipe] = 1'b1;
      end
    end

    // Place the store replay, on a blocked pipe when one is free, so a load can have the other
    for (int pipe = 0; pipe < ADDR_PIPE_COUNT; pipe++) begin
      if (sq_replay_live && !store_placed && !taken[pipe] && dc_agu_tag_block_ag_i[pipe]) begin
        sq_pick[pipe] = 1'b1;
        store_placed  = 1'b1;
      end
    end
    for (int pipe = 0; pipe < ADDR_PIPE_COUNT; pipe++) begin
      if (sq_replay_live && !store_placed && !taken[pipe]) begin
        sq_pick[pipe] = 1'b1;
        store_placed  = 1'b1;
      end
    end
    taken = taken | sq_pick;

    // Place load replays, oldest first, each on the lowest free pipe it may use
    for (int candidate = 0; candidate < CANDIDATE_COUNT; candidate++) begin
      load_placed = 1'b0;
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (lq_replay_live[candidate] && !load_placed && !taken[pipe]
            && !dc_agu_tag_block_ag_i[pipe] && pipe_open[pipe]
            && ((pipe < ADDR_PIPE_COUNT) || lq_replay_plain[candidate])) begin
          lq_pick[candidate][pipe] = 1'b1;
          taken[pipe] = 1'b1;
          load_placed = 1'b1;
        end
      end
    end

    // Start fresh operands on their own pipe
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (fresh_live[pipe] && !taken[pipe] && fresh_eligible[pipe] && pipe_open[pipe]
          && !(fresh_load[pipe] && dc_agu_tag_block_ag_i[pipe])) begin
        fresh_pick[pipe] = 1'b1;
        taken[pipe] = 1'b1;
      end
    end

    // Fill an idle drain pipe with a pending drain
    if (drain_ready && !drain_pick && !taken[DRAIN_PIPE] && !dc_agu_tag_block_ag_i[DRAIN_PIPE]) begin
      drain_pick = 1'b1;
      taken[DRAIN_PIPE] = 1'b1;
    end
  end

  // Hand each pipe with a faulting fresh operand to that operand
  // The operand is not parked, so that its tval keeps all 64 bits of the VA. What the arbitration
  // placed on the pipe is not granted and tries again, so the range check meets the arbitration
  // only in these last gates.
  logic [PIPE_COUNT-1:0] fault_take;

  assign fault_take = fresh_live & fresh_fault & pipe_open;
  assign select_fresh = fresh_pick | fault_take;
  assign select_sq = sq_pick & ~fault_take;
  assign select_drain = drain_pick && !fault_take[DRAIN_PIPE];
  assign select_second = second_pick & ~fault_take;
  for (genvar candidate = 0; candidate < CANDIDATE_COUNT; candidate++) begin : g_lq_select
    assign select_lq[candidate] = lq_pick[candidate] & ~fault_take;
  end

  // Count slots left idle while a load waits only for its color
  // The count is taken against the two-wide sustained rate, not the three pipes, because the load
  // pipe is idle in most cycles only for lack of dispatch bandwidth.
  localparam int unsigned ENTERED_WIDTH = $clog2(PIPE_COUNT + 1);
  localparam logic [ENTERED_WIDTH-1:0] SUSTAINED_OPS = ENTERED_WIDTH'(ADDR_PIPE_COUNT);

  logic [ENTERED_WIDTH-1:0] entered_count;

  assign pipe_entered = ag_load | PIPE_COUNT'(ag_store) | ag_drain_pipe;

  always_comb begin
    entered_count = '0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      entered_count = entered_count + ENTERED_WIDTH'(pipe_entered[pipe]);
    end
    agu_mdp_idle_slots_ag_o = '0;
    if (lq_agu_color_held_ag_i && (entered_count < SUSTAINED_OPS)) begin
      agu_mdp_idle_slots_ag_o = IDLE_WIDTH'(SUSTAINED_OPS - entered_count);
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
  // The picks are one-hot per pipe, so the replay payload is an AND-OR of the candidates rather
  // than a chain of priority muxes. A pipe with no winner keeps the fresh operand as its payload,
  // and a fault only switches the last mux to the fresh operand.
  logic [PIPE_COUNT-1:0] select_replay;
  logic [PIPE_COUNT-1:0] select_lq_any;
  logic [PIPE_COUNT-1:0] select_drain_pipe;
  logic [PIPE_COUNT-1:0] keep_fresh;
  tag_stage_t [PIPE_COUNT-1:0] picked_stage;

  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      select_lq_any[pipe] = 1'b0;
      for (int candidate = 0; candidate < CANDIDATE_COUNT; candidate++) begin
        select_lq_any[pipe] |= select_lq[candidate][pipe];
      end
      select_drain_pipe[pipe] = (pipe == DRAIN_PIPE) && select_drain;
      select_replay[pipe] = select_sq[pipe] || select_lq_any[pipe];
      keep_fresh[pipe] = !(select_replay[pipe] || select_drain_pipe[pipe] || select_second[pipe]);

      ag_load[pipe] = (select_fresh[pipe] && fresh_load[pipe]) || select_lq_any[pipe]
          || (select_second[pipe] && !second_store[pipe]);
      ag_store[pipe] = (select_fresh[pipe] && !fresh_load[pipe]) || select_sq[pipe]
          || (select_second[pipe] && second_store[pipe]);

      picked_stage[pipe] = ({$bits(tag_stage_t) {sq_pick[pipe]}} & sq_replay_stage) |
          ({$bits(tag_stage_t) {(pipe == DRAIN_PIPE) && drain_pick}} & drain_stage) |
          ({$bits(tag_stage_t) {second_pick[pipe]}} & second_stage[pipe]);
      for (int candidate = 0; candidate < CANDIDATE_COUNT; candidate++) begin
        picked_stage[pipe] |= {$bits(tag_stage_t) {lq_pick[candidate][pipe]}} &
            lq_replay_stage[candidate];
      end
      ag_stage[pipe] = keep_fresh[pipe] ? fresh_stage[pipe] : picked_stage[pipe];
    end
    ag_drain = select_drain;
    ag_drain_pipe = select_drain_pipe;
  end

  // Start tag reads and TLB lookups
  // A replay with a fault looks nothing up, because its rebuilt VA names a page that no access
  // uses, and a miss there would start a walk.
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_ag_start
    logic fresh_access;
    logic second_access;
    logic replay_access;

    assign fresh_access = select_fresh[pipe] && !fresh_fault[pipe];
    assign second_access = select_second[pipe] && !second_stage[pipe].exception;
    assign replay_access = select_replay[pipe] && !ag_stage[pipe].exception;
    assign agu_dc_tag_read_valid_ag_o[pipe] = ((fresh_access && fresh_load[pipe])
        || (select_lq_any[pipe] && replay_access) || select_drain_pipe[pipe]
        || (second_access && !second_store[pipe])
        || (ag_store[pipe] && !dc_agu_tag_block_ag_i[pipe]))
        && !ag_stage[pipe].address_only;
    assign agu_dc_tag_read_set_ag_o[pipe] =
        ag_stage[pipe].vaddr[LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH];
    assign agu_tlb_lookup_valid_ag_o[pipe] = (fresh_access || replay_access || second_access)
        && !ag_stage[pipe].address_only;
    assign agu_tlb_lookup_addr_ag_o[pipe] = ag_stage[pipe].vaddr[ADDR_WIDTH-1:0];
    assign agu_tlb_lookup_store_ag_o[pipe] = ag_stage[pipe].store_class;
    assign agu_tlb_lookup_physical_ag_o[pipe] = ag_stage[pipe].physical;
  end

  // Count drain wait cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_count_q <= '0;
    end else begin
      drain_wait_count_q <= drain_wait_count_d;
    end
  end

  // Hold the first part of each split access for one cycle and derive the second part from it
  // The second part may start on the next page, so its address is checked again. The increment
  // works on the register, away from the address add of the fresh operands.
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_second
    logic first_part;

    assign first_part = (ag_load[pipe] || ag_store[pipe]) && ag_stage[pipe].split.valid
        && !ag_stage[pipe].split.part;
    assign second_live[pipe] = second_valid_q[pipe] && !(top_agu_flush_valid_i && (
        second_store[pipe] ? sq_younger(second_q[pipe].index, top_agu_flush_i.sq_index) :
                               lq_younger(second_q[pipe].index, top_agu_flush_i.lq_index)));

    always_comb begin
      second_stage[pipe] = second_q[pipe];
      second_stage[pipe].vaddr = second_part_vaddr(second_q[pipe].vaddr[XLEN-1:DW_OFFSET_WIDTH]);
      second_stage[pipe].mask = second_part_mask(second_q[pipe].size, second_q[pipe].split.offset);
      second_stage[pipe].split.part = 1'b1;
      second_stage[pipe].exception =
          range_fault(second_stage[pipe].vaddr[XLEN-1:SV39_TOP_BIT], translate, sv48);
      if (second_store[pipe]) begin
        second_stage[pipe].cause = translate ? CAUSE_STORE_PAGE : CAUSE_STORE_ACCESS;
      end else begin
        second_stage[pipe].cause = translate ? CAUSE_LOAD_PAGE : CAUSE_LOAD_ACCESS;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        second_valid_q[pipe] <= 1'b0;
      end else begin
        second_valid_q[pipe] <= first_part;
      end
    end

    // Keep the store bit on the address pipes only, because the load pipe carries no store
    if (pipe < ADDR_PIPE_COUNT) begin : g_store_bit
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          second_store_q[pipe] <= 1'b0;
        end else begin
          second_store_q[pipe] <= ag_store[pipe];
        end
      end
      assign second_store[pipe] = second_store_q[pipe];
    end else begin : g_no_store_bit
      assign second_store[pipe] = 1'b0;
    end

    // Load the payload every cycle, because an enable from the arbitration and the range check
    // would fan out to every bit at the end of AG
    always_ff @(posedge clk_i) begin
      second_q[pipe] <= ag_stage[pipe];
    end
  end

  assign ag_second_part_o = select_second;
  assign ag_load_o = ag_load;
  assign ag_store_o = ag_store[ADDR_PIPE_COUNT-1:0];
  assign ag_drain_o = ag_drain;
  assign ag_stage_o = ag_stage;

  // Entry fields this stage does not use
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
