// Netlist reset from unknown state

`timescale 1ns / 1ps

module rdl_top_reset_tb;

  import rdl_pkg::*;

  localparam int unsigned ClockHalfPeriod = 5;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned CheckCycles = 200;
  localparam int unsigned QuietCycles = 100;
  localparam int unsigned StepLimit = 400;
  localparam int unsigned LoopLength = 16;
  localparam int unsigned LoopPasses = 2;
  localparam int unsigned HoldCycles = 24;

  localparam int unsigned DispatchOpWidth = 91;
  localparam int unsigned AddrIssueWidth = 83;
  localparam int unsigned DataIssueWidth = 70;
  localparam int unsigned RetireOpWidth = 14;
  localparam int unsigned FlushWidth = 12;
  localparam int unsigned XlateCtxWidth = 24;
  localparam int unsigned CsrReqWidth = 77;
  localparam int unsigned WalkRespWidth = 68;
  localparam int unsigned ClusterRespWidth = 264;
  localparam int unsigned ClusterSnoopWidth = 35;
  localparam int unsigned WritebackWidth = 76;
  localparam int unsigned RetireStatusWidth = 20;
  localparam int unsigned CsrRespWidth = 65;
  localparam int unsigned WalkReqWidth = 37;
  localparam int unsigned ClusterReqWidth = 298;
  localparam int unsigned ClusterSrespWidth = 297;
  localparam int unsigned QueuePtrWidth = 6;
  localparam int unsigned PipeCount = 3;

  // Machine mode, bare translation
  localparam logic [XlateCtxWidth-1:0] XlateIdle = {2'd3, 4'd0, 16'd0, 1'b0, 1'b0};

  localparam int unsigned ControlCount = 12;

  logic clk_i;
  logic rst_ni;

  logic [1:0] core_lsu_dispatch_valid_i;
  logic [2*DispatchOpWidth-1:0] core_lsu_dispatch_op_i;
  logic lsu_core_dispatch_ready_o;
  logic [QueuePtrWidth-1:0] lsu_core_lq_tail_o;
  logic [QueuePtrWidth-1:0] lsu_core_sq_tail_o;
  logic [PipeCount-1:0] core_lsu_addr_valid_i;
  logic [PipeCount*AddrIssueWidth-1:0] core_lsu_addr_i;
  logic core_lsu_data_valid_i;
  logic [DataIssueWidth-1:0] core_lsu_data_i;
  logic [PipeCount-1:0] lsu_core_wb_valid_o;
  logic [PipeCount*WritebackWidth-1:0] lsu_core_wb_o;
  logic [1:0] core_lsu_retire_valid_i;
  logic [2*RetireOpWidth-1:0] core_lsu_retire_i;
  logic [RetireStatusWidth-1:0] lsu_core_retire_status_o;
  logic core_lsu_flush_valid_i;
  logic [FlushWidth-1:0] core_lsu_flush_i;
  logic [XlateCtxWidth-1:0] core_lsu_xlate_ctx_i;
  logic core_lsu_csr_valid_i;
  logic [CsrReqWidth-1:0] core_lsu_csr_i;
  logic lsu_core_csr_valid_o;
  logic [CsrRespWidth-1:0] lsu_core_csr_o;
  logic lsu_ptw_req_valid_o;
  logic [WalkReqWidth-1:0] lsu_ptw_req_o;
  logic ptw_lsu_req_ready_i;
  logic ptw_lsu_resp_valid_i;
  logic [WalkRespWidth-1:0] ptw_lsu_resp_i;
  logic lsu_l2_req_valid_o;
  logic [ClusterReqWidth-1:0] lsu_l2_req_o;
  logic l2_lsu_req_ready_i;
  logic l2_lsu_resp_valid_i;
  logic [ClusterRespWidth-1:0] l2_lsu_resp_i;
  logic lsu_l2_resp_ready_o;
  logic l2_lsu_snoop_valid_i;
  logic [ClusterSnoopWidth-1:0] l2_lsu_snoop_i;
  logic lsu_l2_snoop_ready_o;
  logic lsu_l2_sresp_valid_o;
  logic [ClusterSrespWidth-1:0] lsu_l2_sresp_o;
  logic l2_lsu_sresp_ready_i;

  rdl_top u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_lsu_dispatch_valid_i(core_lsu_dispatch_valid_i),
      .core_lsu_dispatch_op_i(core_lsu_dispatch_op_i),
      .lsu_core_dispatch_ready_o(lsu_core_dispatch_ready_o),
      .lsu_core_lq_tail_o(lsu_core_lq_tail_o),
      .lsu_core_sq_tail_o(lsu_core_sq_tail_o),
      .core_lsu_addr_valid_i(core_lsu_addr_valid_i),
      .core_lsu_addr_i(core_lsu_addr_i),
      .core_lsu_data_valid_i(core_lsu_data_valid_i),
      .core_lsu_data_i(core_lsu_data_i),
      .lsu_core_wb_valid_o(lsu_core_wb_valid_o),
      .lsu_core_wb_o(lsu_core_wb_o),
      .core_lsu_retire_valid_i(core_lsu_retire_valid_i),
      .core_lsu_retire_i(core_lsu_retire_i),
      .lsu_core_retire_status_o(lsu_core_retire_status_o),
      .core_lsu_flush_valid_i(core_lsu_flush_valid_i),
      .core_lsu_flush_i(core_lsu_flush_i),
      .core_lsu_xlate_ctx_i(core_lsu_xlate_ctx_i),
      .core_lsu_csr_valid_i(core_lsu_csr_valid_i),
      .core_lsu_csr_i(core_lsu_csr_i),
      .lsu_core_csr_valid_o(lsu_core_csr_valid_o),
      .lsu_core_csr_o(lsu_core_csr_o),
      .lsu_ptw_req_valid_o(lsu_ptw_req_valid_o),
      .lsu_ptw_req_o(lsu_ptw_req_o),
      .ptw_lsu_req_ready_i(ptw_lsu_req_ready_i),
      .ptw_lsu_resp_valid_i(ptw_lsu_resp_valid_i),
      .ptw_lsu_resp_i(ptw_lsu_resp_i),
      .lsu_l2_req_valid_o(lsu_l2_req_valid_o),
      .lsu_l2_req_o(lsu_l2_req_o),
      .l2_lsu_req_ready_i(l2_lsu_req_ready_i),
      .l2_lsu_resp_valid_i(l2_lsu_resp_valid_i),
      .l2_lsu_resp_i(l2_lsu_resp_i),
      .lsu_l2_resp_ready_o(lsu_l2_resp_ready_o),
      .l2_lsu_snoop_valid_i(l2_lsu_snoop_valid_i),
      .l2_lsu_snoop_i(l2_lsu_snoop_i),
      .lsu_l2_snoop_ready_o(lsu_l2_snoop_ready_o),
      .lsu_l2_sresp_valid_o(lsu_l2_sresp_valid_o),
      .lsu_l2_sresp_o(lsu_l2_sresp_o),
      .l2_lsu_sresp_ready_i(l2_lsu_sresp_ready_i)
  );

  // Control outputs of rdl_top
  logic [ControlCount-1:0] control_unknown;
  string control_name[ControlCount];
  int unsigned first_unknown_cycle[ControlCount];
  int unsigned unknown_cycles[ControlCount];

  assign control_unknown[0] = $isunknown(lsu_core_dispatch_ready_o);
  assign control_unknown[1] = $isunknown(lsu_core_lq_tail_o);
  assign control_unknown[2] = $isunknown(lsu_core_sq_tail_o);
  assign control_unknown[3] = $isunknown(lsu_core_wb_valid_o);
  assign control_unknown[4] = $isunknown(
      lsu_core_retire_status_o[RetireStatusWidth-1-:QueuePtrWidth]
  );
  assign control_unknown[5] = $isunknown(
      lsu_core_retire_status_o[RetireStatusWidth-1-QueuePtrWidth]
  );
  assign control_unknown[6] = $isunknown(lsu_core_csr_valid_o);
  assign control_unknown[7] = $isunknown(lsu_ptw_req_valid_o);
  assign control_unknown[8] = $isunknown(lsu_l2_req_valid_o);
  assign control_unknown[9] = $isunknown(lsu_l2_resp_ready_o);
  assign control_unknown[10] = $isunknown(lsu_l2_snoop_ready_o);
  assign control_unknown[11] = $isunknown(lsu_l2_sresp_valid_o);

  initial begin
    control_name[0]  = "lsu_core_dispatch_ready_o";
    control_name[1]  = "lsu_core_lq_tail_o";
    control_name[2]  = "lsu_core_sq_tail_o";
    control_name[3]  = "lsu_core_wb_valid_o";
    control_name[4]  = "lsu_core_retire_status_o.ready_index";
    control_name[5]  = "lsu_core_retire_status_o.replay_valid";
    control_name[6]  = "lsu_core_csr_valid_o";
    control_name[7]  = "lsu_ptw_req_valid_o";
    control_name[8]  = "lsu_l2_req_valid_o";
    control_name[9]  = "lsu_l2_resp_ready_o";
    control_name[10] = "lsu_l2_snoop_ready_o";
    control_name[11] = "lsu_l2_sresp_valid_o";
  end

  // Count unknown payload bits, reported but not judged
  function automatic int unsigned unknown_bits(logic [ClusterReqWidth-1:0] value);
    int unsigned count = 0;
    for (int unsigned bit_index = 0; bit_index < ClusterReqWidth; bit_index++) begin
      if ($isunknown(value[bit_index])) begin
        count++;
      end
    end
    return count;
  endfunction

  // Drive every input to its idle value
  task automatic drive_idle();
    core_lsu_dispatch_valid_i = '0;
    core_lsu_dispatch_op_i = '0;
    core_lsu_addr_valid_i = '0;
    core_lsu_addr_i = '0;
    core_lsu_data_valid_i = 1'b0;
    core_lsu_data_i = '0;
    core_lsu_retire_valid_i = '0;
    core_lsu_retire_i = '0;
    core_lsu_flush_valid_i = 1'b0;
    core_lsu_flush_i = '0;
    core_lsu_xlate_ctx_i = XlateIdle;
    core_lsu_csr_valid_i = 1'b0;
    core_lsu_csr_i = '0;
    ptw_lsu_req_ready_i = 1'b0;
    ptw_lsu_resp_valid_i = 1'b0;
    ptw_lsu_resp_i = '0;
    l2_lsu_req_ready_i = 1'b0;
    l2_lsu_resp_valid_i = 1'b0;
    l2_lsu_resp_i = '0;
    l2_lsu_snoop_valid_i = 1'b0;
    l2_lsu_snoop_i = '0;
    l2_lsu_sresp_ready_i = 1'b0;
  endtask

  initial begin
    clk_i = 1'b0;
    forever #(ClockHalfPeriod) clk_i = ~clk_i;
  end

  // Cluster side
  // The L2 takes every request and snoop response at once. It answers GetS with GrantE and
  // GetM with GrantM, two beats each, and a PutM with a PutAck once both beats are in. A grant
  // waits while the GrantAck of an earlier grant of its line is still out.
  bit l2_running;
  cluster_resp_t l2_responses[$];
  cluster_req_t l2_gets[$];
  line_addr_t l2_granted[$];
  int unsigned l2_get_count;
  int unsigned l2_put_count;

  function automatic logic [BEAT_WIDTH-1:0] line_beat(line_addr_t line, logic beat);
    logic [BEAT_WIDTH-1:0] value;
    for (int unsigned word = 0; word < BEAT_WIDTH / XLEN; word++) begin
      value[word*XLEN+:XLEN] = {16'h5a00, 8'(word + (beat ? 4 : 0)), 6'd0, line};
    end
    return value;
  endfunction

  function automatic bit line_granted(line_addr_t line);
    foreach (l2_granted[index]) begin
      if (l2_granted[index] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  initial begin
    cluster_req_t request;
    cluster_sresp_t answer;
    cluster_resp_t response;

    wait (l2_running);
    l2_lsu_req_ready_i = 1'b1;
    l2_lsu_sresp_ready_i = 1'b1;
    ptw_lsu_req_ready_i = 1'b1;
    forever begin
      @(negedge clk_i);

      // Take the request of this cycle
      if (lsu_l2_req_valid_o === 1'b1) begin
        request = lsu_l2_req_o;
        if (request.op == REQ_PUT_M) begin
          if (request.beat) begin
            response = '0;
            response.op = RESP_PUT_ACK;
            response.txn_id = request.txn_id;
            l2_responses.push_back(response);
            l2_put_count++;
          end
        end else if (!$isunknown(request.op)) begin
          l2_gets.push_back(request);
          l2_get_count++;
        end
      end

      // Take the GrantAck of this cycle
      if (lsu_l2_sresp_valid_o === 1'b1) begin
        answer = lsu_l2_sresp_o;
        if (answer.op == SRESP_GRANT_ACK) begin
          foreach (l2_granted[index]) begin
            if (l2_granted[index] == answer.line_addr) begin
              l2_granted.delete(index);
              break;
            end
          end
        end
      end

      // Grant the oldest request whose line is free
      foreach (l2_gets[index]) begin
        if (!line_granted(l2_gets[index].line_addr)) begin
          request = l2_gets[index];
          l2_gets.delete(index);
          l2_granted.push_back(request.line_addr);
          for (int beat = 0; beat < BEAT_COUNT; beat++) begin
            response = '0;
            response.op = request.op == REQ_GET_S ? RESP_GRANT_E : RESP_GRANT_M;
            response.txn_id = request.txn_id;
            response.beat = beat[0];
            response.data = line_beat(request.line_addr, beat[0]);
            l2_responses.push_back(response);
          end
          break;
        end
      end

      // Offer the oldest response, which the LSU takes at the next edge when ready is high
      if (l2_responses.size() > 0) begin
        l2_lsu_resp_valid_i = 1'b1;
        l2_lsu_resp_i = l2_responses[0];
        if (lsu_l2_resp_ready_o === 1'b1) begin
          void'(l2_responses.pop_front());
        end
      end else begin
        l2_lsu_resp_valid_i = 1'b0;
        l2_lsu_resp_i = '0;
      end
    end
  end

  // Writeback record by ROB tag
  bit wb_seen[1<<ROB_TAG_WIDTH];
  bit wb_exception[1<<ROB_TAG_WIDTH];

  initial begin
    writeback_t writeback;
    wait (l2_running);
    forever begin
      @(negedge clk_i);
      for (int unsigned slot = 0; slot < PipeCount; slot++) begin
        writeback = lsu_core_wb_o[slot*WritebackWidth+:WritebackWidth];
        if (lsu_core_wb_valid_o[slot] === 1'b1 && !$isunknown(writeback.rob_tag)) begin
          wb_seen[writeback.rob_tag] = 1'b1;
          wb_exception[writeback.rob_tag] = writeback.exception !== 1'b0;
        end
      end
    end
  end

  // Core side
  // Each step waits at most StepLimit cycles. The first step that runs out stops the traffic
  // and is reported, because an unknown state can stall the ports as well as the outputs.
  string traffic_fault;
  int unsigned traffic_steps;
  lq_ptr_t lq_tail;
  sq_ptr_t sq_tail;

  function automatic bit lq_older(lq_ptr_t first, lq_ptr_t second);
    return (first.wrap == second.wrap) ? first.index < second.index : first.index > second.index;
  endfunction

  function automatic lq_ptr_t lq_next(lq_ptr_t pointer);
    lq_ptr_t next = pointer;
    if (pointer.index == LQ_INDEX_WIDTH'(LQ_DEPTH - 1)) begin
      next.index = '0;
      next.wrap = ~pointer.wrap;
    end else begin
      next.index = pointer.index + 1'b1;
    end
    return next;
  endfunction

  function automatic sq_ptr_t sq_next(sq_ptr_t pointer);
    sq_ptr_t next = pointer;
    if (pointer.index == SQ_INDEX_WIDTH'(SQ_DEPTH - 1)) begin
      next.index = '0;
      next.wrap = ~pointer.wrap;
    end else begin
      next.index = pointer.index + 1'b1;
    end
    return next;
  endfunction

  // One memory operation with the entries it holds
  typedef struct {
    bit present;
    string name;
    dispatch_op_t dispatch;
    bit has_lq;
    bit has_sq;
    lq_ptr_t lq;
    sq_ptr_t sq;
    logic [XLEN-1:0] address;
    logic [XLEN-1:0] data;
  } traffic_op_t;

  // The loop body repeats its PCs, so each pass reads the predictor words that the last one trained
  int unsigned pass;

  function automatic traffic_op_t make_op(string name, mem_op_e kind, int unsigned position,
                                          logic [XLEN-1:0] address, logic [XLEN-1:0] data);
    traffic_op_t op;
    op.present = 1'b1;
    op.name = $sformatf("%s (pass %0d)", name, pass);
    op.dispatch = '0;
    op.dispatch.rob_tag = rob_tag_t'(pass * LoopLength + position);
    op.dispatch.pc = 64'h8000_0000 + 64'(position) * 4;
    op.dispatch.opcode.op = kind;
    op.dispatch.opcode.size = SIZE_DOUBLE;
    op.has_lq = kind != MEM_STORE;
    op.has_sq = kind != MEM_LOAD && kind != MEM_FENCE;
    op.address = address;
    op.data = data;
    return op;
  endfunction

  function automatic retire_op_t retire_of(traffic_op_t op);
    retire_op_t retire = '0;
    retire.lq_valid = op.has_lq;
    retire.lq_index = op.lq;
    retire.sq_valid = op.has_sq;
    retire.sq_index = op.sq;
    return retire;
  endfunction

  // Wait for an output condition, counting cycles against StepLimit
  task automatic step_done(string step, bit reached);
    if (!reached && traffic_fault == "") begin
      traffic_fault = step;
      $display("[reset_known] traffic stopped: %s not reached within %0d cycles", step, StepLimit);
    end
  endtask

  // Dispatch two operations together and give them their entries
  task automatic dispatch_pair(ref traffic_op_t first, ref traffic_op_t second);
    int unsigned waited = 0;
    if (traffic_fault != "") return;
    while (lsu_core_dispatch_ready_o !== 1'b1 && waited < StepLimit) begin
      @(negedge clk_i);
      waited++;
    end
    if (lsu_core_dispatch_ready_o !== 1'b1) begin
      step_done($sformatf("dispatch of %s", first.name), 1'b0);
      return;
    end
    if (first.has_lq) begin
      first.lq = lq_tail;
      lq_tail = lq_next(lq_tail);
    end
    if (first.has_sq) begin
      first.sq = sq_tail;
      sq_tail = sq_next(sq_tail);
    end
    if (second.present && second.has_lq) begin
      second.lq = lq_tail;
      lq_tail = lq_next(lq_tail);
    end
    if (second.present && second.has_sq) begin
      second.sq = sq_tail;
      sq_tail = sq_next(sq_tail);
    end
    wb_seen[first.dispatch.rob_tag] = 1'b0;
    if (second.present) begin
      wb_seen[second.dispatch.rob_tag] = 1'b0;
    end
    core_lsu_dispatch_valid_i = {second.present, 1'b1};
    core_lsu_dispatch_op_i = {second.dispatch, first.dispatch};
    @(negedge clk_i);
    core_lsu_dispatch_valid_i = '0;
    core_lsu_dispatch_op_i = '0;
    traffic_steps++;
    $display("[reset_known] dispatched %s (LQ %0d, SQ %0d) at %0t", first.name,
             first.has_lq ? int'(first.lq.index) : -1, first.has_sq ? int'(first.sq.index) : -1,
             $time);
    if (second.present) begin
      $display("[reset_known] dispatched %s (LQ %0d, SQ %0d) at %0t", second.name,
               second.has_lq ? int'(second.lq.index) : -1,
               second.has_sq ? int'(second.sq.index) : -1, $time);
    end
  endtask

  // Issue the addresses of two operations on slots 0 and 1, then their data, one a cycle
  task automatic issue_operands(traffic_op_t first, traffic_op_t second);
    traffic_op_t pair[2];
    addr_issue_t address;
    data_issue_t data;
    if (traffic_fault != "") return;
    pair[0] = first;
    pair[1] = second;
    for (int slot = 0; slot < 2; slot++) begin
      if (pair[slot].present && pair[slot].dispatch.opcode.op != MEM_FENCE) begin
        address = '0;
        address.target = pair[slot].has_lq ? QUEUE_LQ : QUEUE_SQ;
        address.index = pair[slot].has_lq ? QueuePtrWidth'(pair[slot].lq) :
            QueuePtrWidth'(pair[slot].sq);
        address.base = pair[slot].address;
        core_lsu_addr_valid_i[slot] = 1'b1;
        core_lsu_addr_i[slot*AddrIssueWidth+:AddrIssueWidth] = address;
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      if (pair[slot].present && pair[slot].has_sq && pair[slot].dispatch.opcode.op != MEM_LR) begin
        data.index = pair[slot].sq;
        data.data = pair[slot].data;
        core_lsu_data_valid_i = 1'b1;
        core_lsu_data_i = data;
        @(negedge clk_i);
        core_lsu_addr_valid_i = '0;
        core_lsu_addr_i = '0;
        core_lsu_data_valid_i = 1'b0;
        core_lsu_data_i = '0;
      end
    end
    if (core_lsu_addr_valid_i != '0) begin
      @(negedge clk_i);
      core_lsu_addr_valid_i = '0;
      core_lsu_addr_i = '0;
    end
  endtask

  // Wait until the retire status passes an LQ entry
  task automatic wait_ready(traffic_op_t op);
    int unsigned waited = 0;
    retire_status_t status;
    if (traffic_fault != "") return;
    forever begin
      status = lsu_core_retire_status_o;
      if (!$isunknown(status.ready_index) && lq_older(op.lq, status.ready_index)) break;
      if (waited == StepLimit) begin
        step_done($sformatf("ready index past %s", op.name), 1'b0);
        return;
      end
      @(negedge clk_i);
      waited++;
    end
  endtask

  // Wait for the writeback of an operation, which must carry no exception
  task automatic wait_writeback(traffic_op_t op);
    int unsigned waited = 0;
    rob_tag_t rob_tag = op.dispatch.rob_tag;
    if (traffic_fault != "") return;
    while (!wb_seen[rob_tag] && waited < StepLimit) begin
      @(negedge clk_i);
      waited++;
    end
    if (!wb_seen[rob_tag]) begin
      step_done($sformatf("writeback of %s", op.name), 1'b0);
    end else if (wb_exception[rob_tag]) begin
      step_done($sformatf("writeback of %s without exception", op.name), 1'b0);
    end else begin
      $display("[reset_known] %s wrote back by %0t", op.name, $time);
    end
    @(negedge clk_i);
  endtask

  // Retire one operation in slot 0, or an older one in slot 0 and another in slot 1
  task automatic retire_ops(traffic_op_t first, bit two, traffic_op_t second);
    if (traffic_fault != "") return;
    core_lsu_retire_valid_i = {two, 1'b1};
    core_lsu_retire_i = {two ? retire_of(second) : retire_op_t'('0), retire_of(first)};
    @(negedge clk_i);
    core_lsu_retire_valid_i = '0;
    core_lsu_retire_i = '0;
    traffic_steps++;
    if (two) begin
      $display("[reset_known] retired %s in slot 0 and %s in slot 1 at %0t", first.name,
               second.name, $time);
    end else begin
      $display("[reset_known] retired %s in slot 0 at %0t", first.name, $time);
    end
  endtask

  // Wait until a load is ready or replays. A load that read ahead of an older store to its
  // bytes replays at that store's check.
  bit replayed;

  task automatic wait_replay(traffic_op_t op);
    int unsigned waited = 0;
    retire_status_t status;
    replayed = 1'b0;
    if (traffic_fault != "") return;
    forever begin
      status = lsu_core_retire_status_o;
      if (status.replay_valid === 1'b1 && status.replay_index === op.lq) begin
        replayed = 1'b1;
        $display("[reset_known] %s replays at %0t", op.name, $time);
        return;
      end
      if (!$isunknown(status.ready_index) && lq_older(op.lq, status.ready_index)) return;
      if (waited == StepLimit) begin
        step_done($sformatf("ready index past %s, or its replay", op.name), 1'b0);
        return;
      end
      @(negedge clk_i);
      waited++;
    end
  endtask

  // Flush from a load, whose SQ point is the SQ tail
  task automatic flush_from(traffic_op_t op);
    flush_t flush;
    if (traffic_fault != "") return;
    flush.lq_index = op.lq;
    flush.sq_index = sq_tail;
    core_lsu_flush_valid_i = 1'b1;
    core_lsu_flush_i = flush;
    @(negedge clk_i);
    core_lsu_flush_valid_i = 1'b0;
    core_lsu_flush_i = '0;
    lq_tail = op.lq;
    @(negedge clk_i);
    traffic_steps++;
  endtask

  // Write a CSR and wait for its response, which must carry no error
  task automatic write_csr(logic [CSR_ADDR_WIDTH-1:0] address, logic [XLEN-1:0] value);
    csr_req_t request;
    csr_resp_t response;
    int unsigned waited = 0;
    if (traffic_fault != "") return;
    request.write = 1'b1;
    request.addr = address;
    request.wdata = value;
    core_lsu_csr_valid_i = 1'b1;
    core_lsu_csr_i = request;
    @(negedge clk_i);
    core_lsu_csr_valid_i = 1'b0;
    core_lsu_csr_i = '0;
    while (lsu_core_csr_valid_o !== 1'b1 && waited < StepLimit) begin
      @(negedge clk_i);
      waited++;
    end
    response = lsu_core_csr_o;
    step_done($sformatf("response to the write of CSR %h", address),
              lsu_core_csr_valid_o === 1'b1 && response.error === 1'b0);
    traffic_steps++;
  endtask

  // Commit an operation alone in slot 0 and wait for its writeback
  task automatic commit_alone(traffic_op_t op);
    wait_ready(op);
    retire_ops(op, 1'b0, op);
    wait_writeback(op);
  endtask

  // Retire a store in slot 0 and commit an operation behind it in slot 1
  task automatic commit_behind_store(traffic_op_t store, traffic_op_t op);
    wait_writeback(store);
    wait_ready(op);
    retire_ops(store, 1'b1, op);
    wait_writeback(op);
  endtask

  // Fences, atomics and SFENCE.VMA right after reset, into LQ entries that no load has used.
  // Each kind commits once alone in slot 0 and once in slot 1 behind a store, in every pass.
  task automatic run_loop_body();
    localparam logic [XLEN-1:0] LineA = 64'h1000;
    localparam logic [XLEN-1:0] LineB = 64'h2040;
    localparam logic [XLEN-1:0] LineC = 64'h3080;
    traffic_op_t fence_a, lr_a, sc_a, amo_a, sfence_a, fence_b;
    traffic_op_t store_1, sc_b, store_2, amo_b, store_3, sfence_b, store_4, fence_c, store_5, lr_b;
    int unsigned position = 1;

    // Slot 0 alone
    fence_a = make_op("FENCE", MEM_FENCE, position++, '0, '0);
    lr_a = make_op("LR.D", MEM_LR, position++, LineA, '0);
    dispatch_pair(fence_a, lr_a);
    issue_operands(lr_a, fence_a);
    commit_alone(fence_a);
    commit_alone(lr_a);

    sc_a = make_op("SC.D", MEM_SC, position++, LineA, 64'h1111);
    amo_a = make_op("AMOADD.D", MEM_AMO, position++, LineA + 8, 64'h2222);
    amo_a.dispatch.opcode.amo = AMO_ADD;
    dispatch_pair(sc_a, amo_a);
    issue_operands(sc_a, amo_a);
    commit_alone(sc_a);
    commit_alone(amo_a);

    sfence_a = make_op("SFENCE.VMA", MEM_SFENCE, position++, '0, '0);
    fence_b = make_op("FENCE.TSO", MEM_FENCE, position++, '0, '0);
    fence_b.dispatch.opcode.amo = amo_op_e'(FENCE_MODE_TSO);
    fence_b.dispatch.opcode.fence_pred = 4'b0011;
    fence_b.dispatch.opcode.fence_succ = 4'b0011;
    dispatch_pair(sfence_a, fence_b);
    issue_operands(sfence_a, fence_b);
    commit_alone(sfence_a);
    commit_alone(fence_b);

    // Slot 1 behind a store
    store_1 = make_op("SD 1", MEM_STORE, position++, LineB, 64'h3333);
    sc_b = make_op("SC.D", MEM_SC, position++, LineA, 64'h4444);
    dispatch_pair(store_1, sc_b);
    issue_operands(store_1, sc_b);
    commit_behind_store(store_1, sc_b);

    store_2 = make_op("SD 2", MEM_STORE, position++, LineB + 8, 64'h5555);
    amo_b = make_op("AMOSWAP.D", MEM_AMO, position++, LineC, 64'h6666);
    amo_b.dispatch.opcode.amo = AMO_SWAP;
    dispatch_pair(store_2, amo_b);
    issue_operands(store_2, amo_b);
    commit_behind_store(store_2, amo_b);

    store_3 = make_op("SD 3", MEM_STORE, position++, LineC + 8, 64'h7777);
    sfence_b = make_op("SFENCE.VMA", MEM_SFENCE, position++, LineA, 64'h1);
    sfence_b.dispatch.opcode.fence_pred = 4'b0011;
    dispatch_pair(store_3, sfence_b);
    issue_operands(store_3, sfence_b);
    commit_behind_store(store_3, sfence_b);

    store_4 = make_op("SD 4", MEM_STORE, position++, LineB + 16, 64'h8888);
    fence_c = make_op("FENCE RW,RW", MEM_FENCE, position++, '0, '0);
    fence_c.dispatch.opcode.fence_pred = 4'b0011;
    fence_c.dispatch.opcode.fence_succ = 4'b0011;
    dispatch_pair(store_4, fence_c);
    issue_operands(store_4, fence_c);
    commit_behind_store(store_4, fence_c);

    store_5 = make_op("SD 5", MEM_STORE, position++, LineC + 16, 64'h9999);
    lr_b = make_op("LR.D", MEM_LR, position++, LineB, '0);
    dispatch_pair(store_5, lr_b);
    issue_operands(store_5, lr_b);
    commit_behind_store(store_5, lr_b);
  endtask

  // Loads whose predictor words alias those of the fences and SFENCE.VMA above (PC bits 1 and 13
  // flipped), so they read the colors that those retires wrote. Each load's address comes ahead
  // of that of the older store beside it, so the color decides whether it may perform.
  task automatic run_loads();
    localparam logic [XLEN-1:0] Alias = 64'h2002;
    localparam logic [XLEN-1:0] LineA = 64'h1000;
    localparam logic [XLEN-1:0] LineB = 64'h2040;
    traffic_op_t store, load, none;
    int unsigned positions[4] = '{1, 6, 12, 14};
    none = '{default: '0};
    none.present = 1'b0;
    foreach (positions[index]) begin
      store = make_op($sformatf("SD %0d", index + 6), MEM_STORE, 16 + 2 * index + 1,
                      LineB + 8 * index, 64'(index));
      load = make_op($sformatf("LD %0d", index + 1), MEM_LOAD, 16 + 2 * index + 2,
                     (index % 2 == 0 ? LineA : LineB) + 16 * index, '0);
      load.dispatch.pc = (64'h8000_0000 + 64'(positions[index]) * 4) ^ Alias;
      if (index == 0) begin
        load.address = store.address;
      end
      dispatch_pair(store, load);
      issue_operands(load, none);
      issue_operands(store, none);
      wait_writeback(store);
      wait_writeback(load);
      wait_replay(load);
      if (replayed) begin
        flush_from(load);
        load.name = {load.name, " again"};
        load.dispatch.rob_tag += rob_tag_t'(LoopLength);
        dispatch_pair(load, none);
        issue_operands(load, none);
        wait_writeback(load);
      end
      wait_ready(load);
      retire_ops(store, 1'b1, load);
    end
  endtask

  // Loads that the predictor holds, in the mode given. Each load's address comes HoldCycles
  // before that of the older store beside it, so until then the load may perform only when its
  // color is no higher than the global color. Four loads read the predictor words of the fences
  // and atomics above (PC bits 1 and 13 flipped) and two read other words. Three read bytes of
  // their store and replay when they perform early.
  rob_tag_t color_tag = rob_tag_t'(80);

  task automatic run_color_loads(mdp_mode_e mode);
    localparam logic [XLEN-1:0] Alias = 64'h2002;
    localparam logic [XLEN-1:0] LineD = 64'h4000;
    localparam int unsigned StorePosition = 44;
    traffic_op_t store, load, none;
    int unsigned positions[6] = '{1, 3, 40, 6, 10, 42};
    bit overlaps[6] = '{1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0};
    none = '{default: '0};
    none.present = 1'b0;

    // Switch the predictor mode
    write_csr(CSR_MDPCTL, 64'(mode));
    $display("[reset_known] loads held by color in %s mode", mode.name());

    foreach (positions[index]) begin
      store = make_op("", MEM_STORE, StorePosition + index, LineD + 64 * index,
                      64'(mode) << 8 | 64'(index + 16));
      store.name = $sformatf("SD %0d (%s)", index + 10, mode.name());
      store.dispatch.rob_tag = color_tag++;
      load = make_op("", MEM_LOAD, positions[index], overlaps[index] ? store.address :
                     store.address + 32, '0);
      load.name = $sformatf("LD %0d (%s)", index + 5, mode.name());
      load.dispatch.rob_tag = color_tag++;
      if (positions[index] <= LoopLength) begin
        load.dispatch.pc ^= Alias;
      end

      // Issue the load, and hold the store address while the color decides
      dispatch_pair(store, load);
      issue_operands(load, none);
      if (traffic_fault != "") return;
      repeat (HoldCycles) @(negedge clk_i);
      $display("[reset_known] %s %s while the address of %s was held", load.name,
               wb_seen[load.dispatch.rob_tag] ? "performed" : "waited", store.name);

      // Release the store and retire both
      issue_operands(store, none);
      wait_writeback(store);
      wait_writeback(load);
      wait_replay(load);
      if (replayed) begin
        flush_from(load);
        load.name = {load.name, " again"};
        load.dispatch.rob_tag = color_tag++;
        dispatch_pair(load, none);
        issue_operands(load, none);
        wait_writeback(load);
      end
      wait_ready(load);
      retire_ops(store, 1'b1, load);
    end
  endtask

  task automatic run_traffic();
    lq_tail = '0;
    sq_tail = '0;

    // Select the basic predictor mode, in which dispatch gives every LQ entry a color
    write_csr(CSR_MDPCTL, 64'(MDP_BASIC));

    for (pass = 0; pass < LoopPasses; pass++) begin
      run_loop_body();
    end
    run_loads();
    run_color_loads(MDP_BASIC);
    run_color_loads(MDP_AGGRESSIVE);
  endtask

  // Control check, once a cycle from the release of reset until the end
  bit checking;
  int unsigned checked_cycles;

  initial begin
    for (int unsigned index = 0; index < ControlCount; index++) begin
      first_unknown_cycle[index] = 0;
      unknown_cycles[index] = 0;
    end
    wait (checking);
    while (checking) begin
      #1;
      for (int unsigned index = 0; index < ControlCount; index++) begin
        if (control_unknown[index]) begin
          if (unknown_cycles[index] == 0) begin
            first_unknown_cycle[index] = checked_cycles;
          end
          unknown_cycles[index]++;
        end
      end
      if (checked_cycles % 50 == 0) begin
        $display("[reset_known] cycle %0d, unknown controls %b, dispatch ready %b, tails %h %h",
                 checked_cycles, control_unknown, lsu_core_dispatch_ready_o, lsu_core_lq_tail_o,
                 lsu_core_sq_tail_o);
      end
      checked_cycles++;
      @(negedge clk_i);
    end
  end

  initial begin
    int unsigned failing;
    int unsigned payload_unknown;
    int unsigned traffic_end;
    string reason;
    bit skip_reset;

    traffic_fault = "";
    traffic_steps = 0;

    // Hold reset with idle inputs. Under +skip_reset the reset input stays high, and the
    // test must then fail, which shows that the check sees an unknown state.
    skip_reset = $test$plusargs("skip_reset");
    rst_ni = skip_reset ? 1'b1 : 1'b0;
    drive_idle();
    $display("[reset_known] reset %s for %0d cycles from unknown state",
             skip_reset ? "skipped" : "low", ResetCycles);
    repeat (ResetCycles) @(posedge clk_i);

    // Release reset away from the clock edge
    @(negedge clk_i);
    rst_ni = 1'b1;
    $display("[reset_known] reset released at %0t, checking %0d outputs", $time, ControlCount);
    checking = 1'b1;
    l2_running = 1'b1;

    // Run the traffic, then stay quiet long enough for an unknown value to spread
    run_traffic();
    traffic_end = checked_cycles;
    $display("[reset_known] traffic %s after %0d cycles, %0d transfers, %0d grants, %0d put acks",
             traffic_fault == "" ? "complete" : "stopped", traffic_end, traffic_steps,
             l2_get_count, l2_put_count);
    while (checked_cycles < traffic_end + QuietCycles || checked_cycles < CheckCycles) begin
      @(negedge clk_i);
    end
    checking = 1'b0;
    #2;

    // Report the payloads for information
    payload_unknown = unknown_bits(ClusterReqWidth'(lsu_l2_req_o));
    $display("[reset_known] unknown payload bits at the end: l2 request %0d, writeback %0d",
             payload_unknown, unknown_bits(ClusterReqWidth'(lsu_core_wb_o)));

    failing = 0;
    reason  = "";
    for (int unsigned index = 0; index < ControlCount; index++) begin
      if (unknown_cycles[index] != 0) begin
        failing++;
        $display("[reset_known] %s unknown in %0d of %0d cycles, first at cycle %0d",
                 control_name[index], unknown_cycles[index], checked_cycles,
                 first_unknown_cycle[index]);
        if (reason == "") begin
          reason = control_name[index];
        end
      end else begin
        $display("[reset_known] %s known in every cycle", control_name[index]);
      end
    end

    if (failing != 0) begin
      $display(
          "TEST gates.reset_known FAIL %0d of %0d control outputs unknown after reset, first %s",
          failing, ControlCount, reason);
    end else if (traffic_fault != "") begin
      $display("TEST gates.reset_known FAIL traffic stopped at %s", traffic_fault);
    end else begin
      $display("TEST gates.reset_known PASS");
    end
    $finish;
  end

endmodule
