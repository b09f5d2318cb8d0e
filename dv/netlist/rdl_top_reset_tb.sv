// Netlist reset from unknown state

`timescale 1ns / 1ps

module rdl_top_reset_tb;

  localparam int unsigned ClockHalfPeriod = 5;
  localparam int unsigned ResetCycles = 5;
  localparam int unsigned CheckCycles = 200;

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

  initial begin
    int unsigned failing;
    int unsigned payload_unknown;
    string reason;
    bit skip_reset;

    for (int unsigned index = 0; index < ControlCount; index++) begin
      first_unknown_cycle[index] = 0;
      unknown_cycles[index] = 0;
    end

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
    $display("[reset_known] reset released at %0t, checking %0d outputs for %0d cycles", $time,
             ControlCount, CheckCycles);

    // Sample the controls in the middle of each cycle
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      #1;
      for (int unsigned index = 0; index < ControlCount; index++) begin
        if (control_unknown[index]) begin
          if (unknown_cycles[index] == 0) begin
            first_unknown_cycle[index] = cycle;
          end
          unknown_cycles[index]++;
        end
      end
      if (cycle % 50 == 0) begin
        $display("[reset_known] cycle %0d, unknown controls %b, dispatch ready %b, tails %h %h",
                 cycle, control_unknown, lsu_core_dispatch_ready_o, lsu_core_lq_tail_o,
                 lsu_core_sq_tail_o);
      end
      @(negedge clk_i);
    end

    // Report the payloads for information
    payload_unknown = unknown_bits(ClusterReqWidth'(lsu_l2_req_o));
    $display("[reset_known] unknown payload bits at the end: l2 request %0d, writeback %0d",
             payload_unknown, unknown_bits(ClusterReqWidth'(lsu_core_wb_o)));

    failing = 0;
    reason  = "";
    for (int unsigned index = 0; index < ControlCount; index++) begin
      if (unknown_cycles[index] != 0) begin
        failing++;
        $display("[reset_known] %s unknown in %0d cycles, first at cycle %0d", control_name[index],
                 unknown_cycles[index], first_unknown_cycle[index]);
        if (reason == "") begin
          reason = control_name[index];
        end
      end else begin
        $display("[reset_known] %s known in every cycle", control_name[index]);
      end
    end

    if (failing == 0) begin
      $display("TEST gates.reset_known PASS");
    end else begin
      $display(
          "TEST gates.reset_known FAIL %0d of %0d control outputs unknown after reset, first %s",
          failing, ControlCount, reason);
    end
    $finish;
  end

endmodule
