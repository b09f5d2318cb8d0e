// Cluster and walker port buffers

module rdl_top_cluster
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Page-table walker requests
    input logic tlb_top_walk_req_valid_i,
    input walk_req_t tlb_top_walk_req_i,
    output logic top_tlb_walk_req_ready_o,
    output logic lsu_ptw_req_valid_o,
    output walk_req_t lsu_ptw_req_o,
    input logic ptw_lsu_req_ready_i,

    // Cluster request channel
    input logic coh_top_req_valid_i,
    input cluster_req_t coh_top_req_i,
    output logic top_coh_req_ready_o,
    input line_data_t [VICTIM_COUNT-1:0] mshr_top_victim_data_i,
    output logic lsu_l2_req_valid_o,
    output cluster_req_t lsu_l2_req_o,
    input logic l2_lsu_req_ready_i,

    // Cluster response channel
    input logic l2_lsu_resp_valid_i,
    input cluster_resp_t l2_lsu_resp_i,
    output logic lsu_l2_resp_ready_o,
    output logic top_coh_resp_valid_o,
    output cluster_resp_t top_coh_resp_o,
    input logic coh_top_resp_ready_i,

    // Cluster snoop channel
    input logic l2_lsu_snoop_valid_i,
    input cluster_snoop_t l2_lsu_snoop_i,
    output logic lsu_l2_snoop_ready_o,
    output logic top_coh_snoop_valid_o,
    output cluster_snoop_t top_coh_snoop_o,
    input logic coh_top_snoop_ready_i,
    input logic coh_top_snoop_inv_i,

    // Cluster snoop response channel, registered in the agent
    input logic coh_top_sresp_valid_i,
    input cluster_sresp_t coh_top_sresp_i,
    output logic top_coh_sresp_ready_o,
    output logic lsu_l2_sresp_valid_o,
    output cluster_sresp_t lsu_l2_sresp_o,
    input logic l2_lsu_sresp_ready_i
);

  // Request fields a skid entry keeps, the data being read again from the victim entry
  typedef struct packed {
    cluster_req_op_e op;
    logic holds_shared;
    txn_id_t txn_id;
    line_addr_t line_addr;
    logic beat;
  } req_header_t;

  // Walker port register
  // One entry is enough, because the TLB has one walk in flight at a time.
  rdl_fifo #(
      .T(walk_req_t),
      .DEPTH(1)
  ) u_walk_req_buffer (
      .clk_i,
      .rst_ni,
      .push_valid_i(tlb_top_walk_req_valid_i),
      .push_data_i (tlb_top_walk_req_i),
      .push_ready_o(top_tlb_walk_req_ready_o),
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
  logic req_push_snooped;
  logic req_skid_snooped;
  cluster_req_t req_push_data;

  assign top_coh_req_ready_o = port_active_q && !req_skid_valid_q;
  assign req_push = coh_top_req_valid_i && top_coh_req_ready_o;
  assign req_pop = req_head_valid_q && l2_lsu_req_ready_i;
  assign req_skid_to_head = req_pop && req_skid_valid_q;
  assign req_push_to_head = req_push && (!req_head_valid_q || req_pop);
  assign req_push_to_skid = req_push && req_head_valid_q && !req_pop;

  assign req_skid_victim = VICTIM_ID_WIDTH'(req_skid_q.txn_id - txn_id_t'(TXN_VICTIM_BASE));
  assign req_skid_data = (req_skid_q.op != REQ_PUT_M) ? '0 :
      mshr_top_victim_data_i[req_skid_victim][req_skid_q.beat*BEAT_WIDTH+:BEAT_WIDTH];

  // Clear holds_shared of a GetM that is not yet on the port while a SNOOP_INV of its line is
  // looked up. The cache writes the snoop state a cycle before it reports the line gone to
  // the MSHRs, so the whole lookup is covered. A GetM already in the port register is left
  // unchanged, because the L2 may have seen it.
  assign req_push_snooped = coh_top_snoop_inv_i &&
      (coh_top_req_i.line_addr == top_coh_snoop_o.line_addr);
  assign req_skid_snooped = coh_top_snoop_inv_i &&
      (req_skid_q.line_addr == top_coh_snoop_o.line_addr);

  always_comb begin
    req_push_data = coh_top_req_i;
    req_push_data.holds_shared = coh_top_req_i.holds_shared && !req_push_snooped;
  end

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
          holds_shared: req_skid_q.holds_shared && !req_skid_snooped,
          txn_id: req_skid_q.txn_id,
          line_addr: req_skid_q.line_addr,
          beat: req_skid_q.beat,
          data: req_skid_data
      };
    end else if (req_push_to_head) begin
      req_head_q <= req_push_data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_push_to_skid) begin
      req_skid_q <= '{
          op: coh_top_req_i.op,
          holds_shared: req_push_data.holds_shared,
          txn_id: coh_top_req_i.txn_id,
          line_addr: coh_top_req_i.line_addr,
          beat: coh_top_req_i.beat
      };
    end else if (req_skid_valid_q && req_skid_snooped) begin
      req_skid_q.holds_shared <= 1'b0;
    end
  end

  assign lsu_l2_req_valid_o = req_head_valid_q;
  assign lsu_l2_req_o = req_head_q;

  // Response port register
  // One entry is kept, because the MSHRs collect both beats of a grant in their fill buffer.
  // Ready is low in the cycle after a transfer, so the second beat of a grant is taken one
  // cycle later than with two entries.
  rdl_fifo #(
      .T(cluster_resp_t),
      .DEPTH(1)
  ) u_resp_buffer (
      .clk_i,
      .rst_ni,
      .push_valid_i(l2_lsu_resp_valid_i),
      .push_data_i (l2_lsu_resp_i),
      .push_ready_o(lsu_l2_resp_ready_o),
      .pop_valid_o (top_coh_resp_valid_o),
      .pop_data_o  (top_coh_resp_o),
      .pop_ready_i (coh_top_resp_ready_i)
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
      .pop_valid_o (top_coh_snoop_valid_o),
      .pop_data_o  (top_coh_snoop_o),
      .pop_ready_i (coh_top_snoop_ready_i)
  );

  // Snoop response port register, held in the agent
  assign lsu_l2_sresp_valid_o = coh_top_sresp_valid_i;
  assign lsu_l2_sresp_o = coh_top_sresp_i;
  assign top_coh_sresp_ready_o = l2_lsu_sresp_ready_i;

endmodule
