// Core port registers and dispatch

module rdl_top_core
  import rdl_pkg::*;
  import rdl_mdp_pkg::*;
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

    // Retire and flush
    input logic [RETIRE_WIDTH-1:0] core_lsu_retire_valid_i,
    input retire_op_t [RETIRE_WIDTH-1:0] core_lsu_retire_i,
    input logic core_lsu_flush_valid_i,
    input flush_t core_lsu_flush_i,

    // Translation context
    input xlate_ctx_t core_lsu_xlate_ctx_i,

    // CSR access
    input logic core_lsu_csr_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The registers take the low word of write data only.
    input csr_req_t core_lsu_csr_i,
    // verilator lint_on UNUSEDSIGNAL

    // Walker response
    input logic ptw_lsu_resp_valid_i,
    input walk_resp_t ptw_lsu_resp_i,

    // Registered inputs
    output logic [PIPE_COUNT-1:0] top_addr_valid_o,
    output addr_issue_t [PIPE_COUNT-1:0] top_addr_o,
    output logic top_data_valid_o,
    output data_issue_t top_data_o,
    output logic [RETIRE_WIDTH-1:0] top_retire_valid_o,
    output retire_op_t [RETIRE_WIDTH-1:0] top_retire_o,
    output logic top_flush_valid_o,
    output flush_t top_flush_o,
    output xlate_ctx_t top_xlate_ctx_o,
    output logic top_csr_valid_o,
    output csr_req_t top_csr_o,
    output logic top_walk_resp_valid_o,
    output walk_resp_t top_walk_resp_o,

    // Queue tails and room
    input lq_ptr_t lq_top_tail_i,
    input logic [LQ_INDEX_WIDTH:0] lq_top_free_count_i,
    input sq_ptr_t sq_top_tail_i,
    input logic [SQ_INDEX_WIDTH:0] sq_top_free_count_i,

    // Commit of an atomic, FENCE or SFENCE.VMA, and the writeback of the store buffer
    input logic top_core_commit_valid_i,
    input logic top_core_commit_holds_sq_i,
    input logic sb_core_wb_done_i,

    // Allocation
    output logic [DISPATCH_WIDTH-1:0] top_lq_alloc_valid_o,
    output lq_info_t [DISPATCH_WIDTH-1:0] top_lq_alloc_info_o,
    output logic [DISPATCH_WIDTH-1:0] top_sq_alloc_valid_o,
    output sq_info_t [DISPATCH_WIDTH-1:0] top_sq_alloc_info_o,

    // Predictor reads
    output logic [DISPATCH_WIDTH-1:0] top_mdp_read_valid_o,
    output mdp_read_t [DISPATCH_WIDTH-1:0] top_mdp_read_o,
    input logic mdp_top_dispatch_ready_i,
    input logic mdp_top_busy_i,

    // Pipe writeback
    input logic [PIPE_COUNT-1:0] agu_top_wb_valid_i,
    input writeback_t [PIPE_COUNT-1:0] agu_top_wb_i
);

  localparam int unsigned FREE_WIDTH = LQ_INDEX_WIDTH + 2;
  localparam int unsigned CSR_WORD_WIDTH = XLEN;

  // CSR access as registered at the port
  typedef struct packed {
    logic write;
    logic [CSR_ADDR_WIDTH-1:0] addr;
    logic [CSR_WORD_WIDTH-1:0] wdata;
  } csr_word_t;

  // Dispatched op as registered, with its PC folded into the predictor index
  typedef struct packed {
    rob_tag_t rob_tag;
    mdp_index_t mdp_index;
    mem_opcode_t opcode;
  } dispatch_word_t;

  // Input registers
  logic [DISPATCH_WIDTH-1:0] dispatch_valid_q;
  dispatch_word_t [DISPATCH_WIDTH-1:0] dispatch_op_q;
  logic [DISPATCH_WIDTH-1:0] dispatch_lq_q;
  logic [DISPATCH_WIDTH-1:0] dispatch_sq_q;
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

  // Queues each opcode takes
  function automatic logic op_takes_lq(mem_op_e op);
    return op != MEM_STORE;
  endfunction

  function automatic logic op_takes_sq(mem_op_e op);
    return (op != MEM_LOAD) && (op != MEM_FENCE);
  endfunction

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
  // The queue of each op is decoded here, because the opcode register fans out to both queues,
  // the predictor and the barrier logic of the LQ, and a decode behind it did not fit the cycle.
  always_ff @(posedge clk_i) begin
    if (|core_lsu_dispatch_valid_i) begin
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        dispatch_op_q[slot] <= '{
            rob_tag: core_lsu_dispatch_op_i[slot].rob_tag,
            mdp_index: pc_mdp_index(core_lsu_dispatch_op_i[slot].pc),
            opcode: core_lsu_dispatch_op_i[slot].opcode
        };
        dispatch_lq_q[slot] <= op_takes_lq(core_lsu_dispatch_op_i[slot].opcode.op);
        dispatch_sq_q[slot] <= op_takes_sq(core_lsu_dispatch_op_i[slot].opcode.op);
      end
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

  assign top_addr_valid_o = addr_valid_q;
  assign top_addr_o = addr_q;
  assign top_data_valid_o = data_valid_q;
  assign top_data_o = data_q;
  assign top_retire_valid_o = retire_valid_q;
  assign top_retire_o = retire_q;
  assign top_flush_valid_o = flush_valid_q;
  assign top_flush_o = flush_q;
  assign top_xlate_ctx_o = xlate_ctx_q;
  assign top_csr_valid_o = csr_valid_q;
  assign top_csr_o = '{write: csr_q.write, addr: csr_q.addr, wdata: XLEN'(csr_q.wdata)};
  assign top_walk_resp_valid_o = walk_resp_valid_q;
  assign top_walk_resp_o = walk_resp_q;

  // Route dispatched ops to the queues
  lq_ptr_t lq_alloc_base;
  sq_ptr_t sq_alloc_base;
  logic [1:0] lq_alloc_count;
  logic [1:0] sq_alloc_count;
  logic [1:0] lq_accept_count;
  logic [1:0] sq_accept_count;
  logic [DISPATCH_WIDTH-1:0] dispatch_accept;
  logic [DISPATCH_WIDTH-1:0] top_lq_alloc_valid;
  logic [DISPATCH_WIDTH-1:0] top_sq_alloc_valid;

  assign lq_alloc_base = flush_valid_q ? flush_q.lq_index : lq_top_tail_i;
  assign sq_alloc_base = flush_valid_q ? flush_q.sq_index : sq_top_tail_i;

  always_comb begin
    lq_alloc_count = '0;
    sq_alloc_count = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      top_lq_alloc_valid[slot] = dispatch_valid_q[slot] & dispatch_lq_q[slot];
      top_sq_alloc_valid[slot] = dispatch_valid_q[slot] & dispatch_sq_q[slot];
      top_lq_alloc_info_o[slot].rob_tag = dispatch_op_q[slot].rob_tag;
      top_lq_alloc_info_o[slot].opcode = dispatch_op_q[slot].opcode;
      top_lq_alloc_info_o[slot].sq_boundary = sq_ptr_add(sq_alloc_base, {4'b0000, sq_alloc_count});
      top_lq_alloc_info_o[slot].mdp_index = dispatch_op_q[slot].mdp_index;
      top_sq_alloc_info_o[slot].rob_tag = dispatch_op_q[slot].rob_tag;
      top_sq_alloc_info_o[slot].opcode = dispatch_op_q[slot].opcode;
      top_sq_alloc_info_o[slot].mdp_index = dispatch_op_q[slot].mdp_index;
      top_mdp_read_valid_o[slot] = dispatch_valid_q[slot];
      top_mdp_read_o[slot] = '{
          mdp_index: dispatch_op_q[slot].mdp_index,
          lq_valid: top_lq_alloc_valid[slot],
          lq_index: lq_ptr_add(lq_alloc_base, {4'b0000, lq_alloc_count}),
          sq_valid: top_sq_alloc_valid[slot],
          sq_index: sq_ptr_add(sq_alloc_base, {4'b0000, sq_alloc_count})
      };
      lq_alloc_count = lq_alloc_count + {1'b0, top_lq_alloc_valid[slot]};
      sq_alloc_count = sq_alloc_count + {1'b0, top_sq_alloc_valid[slot]};
    end
  end

  assign top_lq_alloc_valid_o = top_lq_alloc_valid;
  assign top_sq_alloc_valid_o = top_sq_alloc_valid;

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

  // Keep a committed operation counted in its queues until the core retires past it
  // The queues free its entries at the commit, but the core counts it in flight until it has seen
  // the writeback and moved on, which shows here only as the next retire after the writeback.
  logic commit_pending_q;
  logic commit_holds_sq_q;
  logic commit_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q  <= 1'b0;
      commit_holds_sq_q <= 1'b0;
      commit_written_q  <= 1'b0;
    end else if (top_core_commit_valid_i) begin
      commit_pending_q  <= 1'b1;
      commit_holds_sq_q <= top_core_commit_holds_sq_i;
      commit_written_q  <= 1'b0;
    end else if (commit_written_q && (|retire_valid_q)) begin
      commit_pending_q <= 1'b0;
      commit_written_q <= 1'b0;
    end else if (commit_pending_q && sb_core_wb_done_i) begin
      commit_written_q <= 1'b1;
    end
  end

  // Ready only when two more ops of any kind fit
  logic [FREE_WIDTH-1:0] lq_space;
  logic [FREE_WIDTH-1:0] sq_space;
  logic dispatch_ready_d;

  assign lq_space = {1'b0, lq_top_free_count_i} - FREE_WIDTH'(lq_alloc_count)
      - FREE_WIDTH'(lq_accept_count) - FREE_WIDTH'(commit_pending_q);
  assign sq_space = {1'b0, sq_top_free_count_i} - FREE_WIDTH'(sq_alloc_count)
      - FREE_WIDTH'(sq_accept_count) - FREE_WIDTH'(commit_pending_q && commit_holds_sq_q);
  assign dispatch_ready_d = !lq_space[FREE_WIDTH-1] && (lq_space >= FREE_WIDTH'(2))
      && !sq_space[FREE_WIDTH-1] && (sq_space >= FREE_WIDTH'(2))
      && mdp_top_dispatch_ready_i && !mdp_top_busy_i;

  // Register core outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_ready_q <= 1'b0;
      lq_tail_q <= '0;
      sq_tail_q <= '0;
    end else begin
      dispatch_ready_q <= dispatch_ready_d;
      lq_tail_q <= lq_top_tail_i;
      sq_tail_q <= sq_top_tail_i;
    end
  end

  assign lsu_core_dispatch_ready_o = dispatch_ready_q;
  assign lsu_core_lq_tail_o = lq_tail_q;
  assign lsu_core_sq_tail_o = sq_tail_q;
  assign lsu_core_wb_valid_o = agu_top_wb_valid_i;
  assign lsu_core_wb_o = agu_top_wb_i;

endmodule
