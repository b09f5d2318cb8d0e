// Address pipe checker

module rdl_agu_checker
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic top_agu_flush_valid_i,
    input flush_t top_agu_flush_i,
    input logic [PIPE_COUNT-1:0] lq_agu_issue_valid_ag_i,
    input lq_issue_t [PIPE_COUNT-1:0] lq_agu_issue_ag_i,
    input logic [PIPE_COUNT-1:0] agu_lq_issue_grant_ag_o,
    input logic [PIPE_COUNT-1:0] park_lq,
    input logic sq_agu_issue_valid_ag_i,
    input logic sq_replay_addr_fault,
    input logic agu_sq_issue_grant_ag_o,
    input logic [PIPE_COUNT-1:0] park_sq,
    input logic sb_agu_drain_valid_ag_i,
    input logic agu_sb_drain_grant_ag_o,
    input logic [PIPE_COUNT-1:0] dc_agu_tag_block_ag_i,
    input logic [PIPE_COUNT-1:0] agu_dc_tag_read_valid_ag_o,
    input logic [PIPE_COUNT-1:0] agu_dc_bank_req_valid_tag_o,
    input dc_lookup_t [PIPE_COUNT-1:0] dc_agu_lookup_tag_i,
    input logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb_o,
    input lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb_o,
    input logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_o,
    input sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_o,
    input logic agu_sb_drain_result_valid_wb_o,
    input logic drain_result_done,
    input wait_event_e drain_result_wait,
    input logic agu_dc_drain_write_valid_wb_o,
    input logic [PIPE_COUNT-1:0] agu_top_wb_valid_o,
    input logic [PIPE_COUNT-1:0] wb_atomic,

    // Internal state
    input logic [PIPE_COUNT-1:0] fresh_live,
    input logic [PIPE_COUNT-1:0] fresh_fault,
    input logic [PIPE_COUNT-1:0] select_fresh,
    input logic [PIPE_COUNT-1:0] select_sq,
    input logic [PIPE_COUNT-1:0][PIPE_COUNT-1:0] select_lq,
    input logic select_drain,
    input logic drain_ready,
    input logic drain_overdue,
    input logic [PIPE_COUNT-1:0] tag_load_valid_q,
    input logic [PIPE_COUNT-1:0] tag_store_valid_q,
    input logic tag_drain_valid_q,
    input logic [PIPE_COUNT-1:0][QUEUE_PTR_WIDTH-1:0] tag_index,
    input logic [PIPE_COUNT-1:0] data_load_valid_q,
    input logic [PIPE_COUNT-1:0] data_store_valid_q,
    input logic data_drain_valid_q,
    input logic [PIPE_COUNT-1:0][QUEUE_PTR_WIDTH-1:0] data_index,
    input logic wb_drain_valid_q,
    input logic [PIPE_COUNT-1:0][BANK_COUNT-1:0] stage_drain_banks,
    input logic [BANK_COUNT-1:0] wb_drain_banks,
    input logic [SB_INDEX_WIDTH-1:0] wb_drain_entry,
    input sb_index_t sb_agu_drain_head_i,
    input logic [PIPE_COUNT-1:0] sb_wb_take,
    input logic [PIPE_COUNT-1:0] data_second_part,
    input logic [PIPE_COUNT-1:0] wb_first_held,
    input logic [PIPE_COUNT-1:0][QUEUE_PTR_WIDTH-1:0] wb_index
);

  default clocking @(posedge clk_i);
  endclocking

  // verilator lint_off SYNCASYNCNET
  // Assertions are off while the asynchronous reset is asserted
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Arbitration
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_pipe
    logic [PIPE_COUNT+2:0] pipe_select;

    assign pipe_select = {
      select_fresh[pipe],
      select_sq[pipe],
      (pipe == 0) && select_drain,
      select_lq[0][pipe],
      select_lq[PIPE_COUNT-1][pipe]
    };

    a_one_op_per_pipe :
    assert property ($onehot0(pipe_select));

    a_fresh_starts_or_parks :
    assert property (fresh_live[pipe] |-> (select_fresh[pipe] != (park_lq[pipe] || park_sq[pipe])));

    a_park_only_live :
    assert property ((park_lq[pipe] || park_sq[pipe]) |-> fresh_live[pipe] && !fresh_fault[pipe]);

    a_park_one_queue :
    assert property (!(park_lq[pipe] && park_sq[pipe]));

    a_fault_takes_pipe :
    assert property (fresh_live[pipe] && fresh_fault[pipe] |-> select_fresh[pipe]);

    a_tag_port_free :
    assert property (agu_dc_tag_read_valid_ag_o[pipe] |-> !dc_agu_tag_block_ag_i[pipe]);

    a_bank_request_on_hit :
    assert property (agu_dc_bank_req_valid_tag_o[pipe] |-> dc_agu_lookup_tag_i[pipe].hit);

    // Stage contents
    a_tag_one_kind :
    assert property ($onehot0(
        {tag_load_valid_q[pipe], tag_store_valid_q[pipe], (pipe == 0) && tag_drain_valid_q}
    ));

    a_data_one_kind :
    assert property ($onehot0(
        {data_load_valid_q[pipe], data_store_valid_q[pipe], (pipe == 0) && data_drain_valid_q}
    ));

    // Flush leaves no younger operation behind
    a_flush_tag_load :
    assert property (top_agu_flush_valid_i |=> !(tag_load_valid_q[pipe] && !lq_ptr_older(
        lq_ptr_t'(tag_index[pipe]), $past(top_agu_flush_i.lq_index)
    )));

    a_flush_tag_store :
    assert property (top_agu_flush_valid_i |=> !(tag_store_valid_q[pipe] && !sq_ptr_older(
        sq_ptr_t'(tag_index[pipe]), $past(top_agu_flush_i.sq_index)
    )));

    a_flush_data_load :
    assert property (top_agu_flush_valid_i |=> !(data_load_valid_q[pipe] && !lq_ptr_older(
        lq_ptr_t'(data_index[pipe]), $past(top_agu_flush_i.lq_index)
    )));

    a_flush_data_store :
    assert property (top_agu_flush_valid_i |=> !(data_store_valid_q[pipe] && !sq_ptr_older(
        sq_ptr_t'(data_index[pipe]), $past(top_agu_flush_i.sq_index)
    )));

    a_flush_wb_load :
    assert property (top_agu_flush_valid_i |=> !(agu_lq_result_valid_wb_o[pipe] && !lq_ptr_older(
        agu_lq_result_wb_o[pipe].index, $past(top_agu_flush_i.lq_index)
    )));

    a_flush_wb_store :
    assert property (top_agu_flush_valid_i |=> !(agu_sq_result_valid_wb_o[pipe] && !sq_ptr_older(
        agu_sq_result_wb_o[pipe].index, $past(top_agu_flush_i.sq_index)
    )));

    // Results
    a_load_one_outcome :
    assert property (agu_lq_result_valid_wb_o[pipe] |-> $onehot(
        {
          agu_lq_result_wb_o[pipe].performed,
          agu_lq_result_wb_o[pipe].exception,
          agu_lq_result_wb_o[pipe].wait_on.kind != WAIT_NONE
        }
    ));

    a_store_one_outcome :
    assert property (agu_sq_result_valid_wb_o[pipe] |-> $onehot(
        {
          agu_sq_result_wb_o[pipe].done,
          agu_sq_result_wb_o[pipe].exception,
          agu_sq_result_wb_o[pipe].wait_on.kind != WAIT_NONE
        }
    ));

    // A store buffer writeback takes a pipe with nothing in WB
    a_sb_writeback_alone :
    assert property (sb_wb_take[pipe] |=> agu_top_wb_valid_o[pipe]
        && !agu_lq_result_valid_wb_o[pipe] && !agu_sq_result_valid_wb_o[pipe]);

    a_writeback_has_result :
    assert property (agu_top_wb_valid_o[pipe] && !$past(
        sb_wb_take[pipe]
    ) |-> (agu_lq_result_valid_wb_o[pipe] &&
           (agu_lq_result_wb_o[pipe].performed || agu_lq_result_wb_o[pipe].exception)) ||
        (agu_sq_result_valid_wb_o[pipe] &&
         (agu_sq_result_wb_o[pipe].done || agu_sq_result_wb_o[pipe].exception)));

    // SFENCE.VMA alone gives a performed result with its VA, and writes back after its commit
    // An atomic from the load queue writes back only a fault, because its result comes after
    // its commit
    a_atomic_no_writeback :
    assert property (agu_lq_result_valid_wb_o[pipe] && wb_atomic[pipe] &&
        agu_lq_result_wb_o[pipe].performed |-> !agu_top_wb_valid_o[pipe]);

    a_result_has_writeback :
    assert property ((agu_lq_result_valid_wb_o[pipe] && (agu_lq_result_wb_o[pipe].wait_on.kind == WAIT_NONE)
        && agu_lq_result_wb_o[pipe].translated && !wb_atomic[pipe])
        || (agu_sq_result_valid_wb_o[pipe] && (agu_sq_result_wb_o[pipe].wait_on.kind == WAIT_NONE))
        |-> agu_top_wb_valid_o[pipe]);

    a_sfence_no_writeback :
    assert property (agu_lq_result_valid_wb_o[pipe] && agu_lq_result_wb_o[pipe].performed
        && !agu_lq_result_wb_o[pipe].translated |-> !agu_top_wb_valid_o[pipe]);
  end

  // Grants
  for (genvar candidate = 0; candidate < PIPE_COUNT; candidate++) begin : g_candidate
    a_lq_grant_one_pipe :
    assert property ($onehot0(select_lq[candidate]));

    a_lq_grant_valid :
    assert property (agu_lq_issue_grant_ag_o[candidate] |-> lq_agu_issue_valid_ag_i[candidate]);
  end

  a_lq_replay_order :
  assert property (lq_agu_issue_valid_ag_i[0] && lq_agu_issue_valid_ag_i[1] |-> lq_ptr_older(
      lq_agu_issue_ag_i[0].index, lq_agu_issue_ag_i[1].index
  ));

  // A faulting fresh operand can take the pipe that the older candidate was placed on
  a_lq_replay_oldest_first :
  assert property (agu_lq_issue_grant_ag_o[1] && lq_agu_issue_valid_ag_i[0]
      && !(|(fresh_live & fresh_fault)) |-> agu_lq_issue_grant_ag_o[0]);

  a_sq_grant_one_pipe :
  assert property ($onehot0(select_sq));

  a_sq_grant_valid :
  assert property (agu_sq_issue_grant_ag_o |-> sq_agu_issue_valid_ag_i);


  // Drains
  a_drain_grant_valid :
  assert property (agu_sb_drain_grant_ag_o |-> sb_agu_drain_valid_ag_i && drain_ready);

  // Drains in flight one behind another never share a bank
  a_drain_tag_data_banks :
  assert property (tag_drain_valid_q && data_drain_valid_q |->
      (stage_drain_banks[0] & stage_drain_banks[1]) == '0);
  a_drain_tag_wb_banks :
  assert property (tag_drain_valid_q && wb_drain_valid_q |->
      (stage_drain_banks[0] & wb_drain_banks) == '0);
  a_drain_data_wb_banks :
  assert property (data_drain_valid_q && wb_drain_valid_q |->
      (stage_drain_banks[1] & wb_drain_banks) == '0);

  a_drain_write_head :
  assert property (agu_dc_drain_write_valid_wb_o |-> wb_drain_entry == sb_agu_drain_head_i);

  a_drain_overdue_wins :
  assert property (drain_ready && drain_overdue && !dc_agu_tag_block_ag_i[0] && !(fresh_live[0] && fresh_fault[0])
      |-> select_drain);

  a_drain_one_outcome :
  assert property (agu_sb_drain_result_valid_wb_o
      |-> drain_result_done != (drain_result_wait != WAIT_NONE));

  a_drain_write_done :
  assert property (agu_dc_drain_write_valid_wb_o
      |-> agu_sb_drain_result_valid_wb_o && drain_result_done);

  a_drain_result_follows_grant :
  assert property (agu_sb_drain_grant_ag_o |=> ##2 agu_sb_drain_result_valid_wb_o);

  // Split accesses: the second part runs one cycle behind its held first part on the same pipe
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_split
    a_second_meets_first :
    assert property (data_second_part[pipe]
        |-> wb_first_held[pipe] && (wb_index[pipe] == data_index[pipe]));

    a_first_meets_second :
    assert property (wb_first_held[pipe]
        |-> data_second_part[pipe] && (wb_index[pipe] == data_index[pipe]));

    a_held_first_silent :
    assert property (wb_first_held[pipe]
        |-> !agu_lq_result_valid_wb_o[pipe] && !agu_sq_result_valid_wb_o[pipe]
        && !agu_top_wb_valid_o[pipe]);
  end

  // Stores never take the load kinds of wait
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_store_wait
    a_store_wait_kind :
    assert property (agu_sq_result_valid_wb_o[pipe] |-> agu_sq_result_wb_o[pipe].wait_on.kind inside {
        WAIT_NONE, WAIT_RETRY, WAIT_WALK, WAIT_SIDE_TABLE});
  end

  // A second part meets its held first part with the same order bit
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_split_order
    a_split_order_match :
    assert property (rdl_agu.u_data.g_data[pipe].second_part
        && rdl_agu.u_data.g_data[pipe].first_present |->
        rdl_agu.u_data.g_data[pipe].first.ordered == rdl_agu.u_data.g_data[pipe].stage.ordered);
  end

endmodule

bind rdl_agu rdl_agu_checker u_rdl_agu_checker (
    .clk_i,
    .rst_ni,
    .top_agu_flush_valid_i,
    .top_agu_flush_i,
    .lq_agu_issue_valid_ag_i,
    .lq_agu_issue_ag_i,
    .agu_lq_issue_grant_ag_o,
    .park_lq(u_slot.park_lq),
    .sq_agu_issue_valid_ag_i,
    .sq_replay_addr_fault(sq_agu_issue_ag_i.addr_fault),
    .agu_sq_issue_grant_ag_o,
    .park_sq(u_slot.park_sq),
    .sb_agu_drain_valid_ag_i,
    .agu_sb_drain_grant_ag_o,
    .dc_agu_tag_block_ag_i,
    .agu_dc_tag_read_valid_ag_o,
    .agu_dc_bank_req_valid_tag_o,
    .dc_agu_lookup_tag_i,
    .agu_lq_result_valid_wb_o,
    .agu_lq_result_wb_o,
    .agu_sq_result_valid_wb_o,
    .agu_sq_result_wb_o,
    .agu_sb_drain_result_valid_wb_o,
    .drain_result_done(agu_sb_drain_result_wb_o.done),
    .drain_result_wait(agu_sb_drain_result_wb_o.wait_on.kind),
    .agu_dc_drain_write_valid_wb_o,
    .agu_top_wb_valid_o,
    .wb_atomic({u_wb.wb_q[1].atomic, u_wb.wb_q[0].atomic}),
    .fresh_live(u_slot.fresh_live),
    .fresh_fault(u_slot.fresh_fault),
    .select_fresh(u_slot.select_fresh),
    .select_sq(u_slot.select_sq),
    .select_lq(u_slot.select_lq),
    .select_drain(u_slot.select_drain),
    .drain_ready(u_slot.drain_ready),
    .drain_overdue(u_slot.drain_wait_count_q == u_slot.DRAIN_WAIT_LIMIT),
    .tag_load_valid_q(u_tag.tag_load_valid_q),
    .tag_store_valid_q(u_tag.tag_store_valid_q),
    .tag_drain_valid_q(u_tag.tag_drain_valid_q),
    .tag_index({u_tag.tag_q[1].index, u_tag.tag_q[0].index}),
    .data_load_valid_q(u_data.data_load_valid_q),
    .data_store_valid_q(u_data.data_store_valid_q),
    .data_drain_valid_q(u_data.data_drain_valid_q),
    .data_index({u_data.data_q[1].index, u_data.data_q[0].index}),
    .wb_drain_valid_q(u_wb.wb_drain_valid_q),
    .stage_drain_banks({u_data.data_q[0].mask, u_tag.tag_q[0].mask}),
    .wb_drain_banks(u_wb.wb_q[0].mask),
    .wb_drain_entry(u_wb.wb_q[0].index[rdl_pkg::SB_INDEX_WIDTH-1:0]),
    .sb_agu_drain_head_i,
    .sb_wb_take(u_wb.sb_wb_take),
    .data_second_part({
      (u_data.data_load_valid_q[1] || u_data.data_store_valid_q[1]) && u_data.data_q[1].split.valid
          && u_data.data_q[1].split.part && !u_data.data_lone[1],
      (u_data.data_load_valid_q[0] || u_data.data_store_valid_q[0]) && u_data.data_q[0].split.valid
          && u_data.data_q[0].split.part && !u_data.data_lone[0]
    }),
    .wb_first_held({
      (u_wb.wb_load_valid_q[1] || u_wb.wb_store_valid_q[1]) && u_wb.wb_q[1].hold,
      (u_wb.wb_load_valid_q[0] || u_wb.wb_store_valid_q[0]) && u_wb.wb_q[0].hold
    }),
    .wb_index({u_wb.wb_q[1].index, u_wb.wb_q[0].index})
);
