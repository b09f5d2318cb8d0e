// Address pipe checker

module rdl_agu_checker
  import rdl_pkg::*;
  import rdl_agu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic top_agu_flush_valid_i,
    input flush_t top_agu_flush_i,
    input logic top_agu_load_pipe_enable_i,
    input logic [PIPE_COUNT-1:0] top_agu_issue_valid_ag_i,
    input addr_issue_t [PIPE_COUNT-1:0] top_agu_issue_ag_i,
    input lq_info_t [PIPE_COUNT-1:0] lq_agu_info_ag_i,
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
    input dc_bank_req_t [PIPE_COUNT-1:0] agu_dc_bank_req_tag_o,
    input logic [PIPE_COUNT-1:0] agu_sq_park_valid_ag_o,

    // Internal state
    input logic [PIPE_COUNT-1:0] fresh_live,
    input logic [PIPE_COUNT-1:0] fresh_fault,
    input logic [PIPE_COUNT-1:0] select_fresh,
    input logic [PIPE_COUNT-1:0] select_sq,
    input logic [PIPE_COUNT-1:0][PIPE_COUNT-1:0] select_lq,
    input logic select_drain,
    input logic [PIPE_COUNT-1:0] select_second,
    input logic [PIPE_COUNT-1:0] ag_load,
    input logic drain_ready,
    input logic drain_overdue,
    input logic [PIPE_COUNT-1:0] tag_load_valid_q,
    input logic [PIPE_COUNT-1:0] tag_store_valid,
    input logic tag_drain_valid_q,
    input tag_stage_t [PIPE_COUNT-1:0] tag_q,
    input logic [PIPE_COUNT-1:0] data_load_valid_q,
    input logic [PIPE_COUNT-1:0] data_store_valid,
    input logic data_drain_valid_q,
    input data_stage_t [PIPE_COUNT-1:0] data_q,
    input logic [PIPE_COUNT-1:0] data_lone,
    input logic [PIPE_COUNT-1:0] wb_load_valid_q,
    input logic [PIPE_COUNT-1:0] wb_store_valid,
    input logic wb_drain_valid_q,
    input wb_stage_t [PIPE_COUNT-1:0] wb_q,
    input sb_index_t sb_agu_drain_head_i,
    input logic [PIPE_COUNT-1:0] sb_wb_take
);

  // Derive the stage views the properties compare
  logic [PIPE_COUNT-1:0][QUEUE_PTR_WIDTH-1:0] tag_index;
  logic [PIPE_COUNT-1:0][QUEUE_PTR_WIDTH-1:0] data_index;
  logic [PIPE_COUNT-1:0][QUEUE_PTR_WIDTH-1:0] wb_index;
  logic [PIPE_COUNT-1:0] wb_atomic;
  logic [PIPE_COUNT-1:0] data_second_part;
  logic [PIPE_COUNT-1:0] wb_first_held;
  logic [1:0][BANK_COUNT-1:0] stage_drain_banks;
  logic [BANK_COUNT-1:0] wb_drain_banks;
  logic [SB_INDEX_WIDTH-1:0] wb_drain_entry;

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_view
    assign tag_index[pipe] = tag_q[pipe].index;
    assign data_index[pipe] = data_q[pipe].index;
    assign wb_index[pipe] = wb_q[pipe].index;
    assign wb_atomic[pipe] = wb_q[pipe].atomic;
    assign data_second_part[pipe] = (data_load_valid_q[pipe] || data_store_valid[pipe])
        && data_q[pipe].split.valid && data_q[pipe].split.part && !data_lone[pipe];
    assign wb_first_held[pipe] = (wb_load_valid_q[pipe] || wb_store_valid[pipe]) && wb_q[pipe].hold;
  end

  assign stage_drain_banks = {data_q[DRAIN_PIPE].mask, tag_q[DRAIN_PIPE].mask};
  assign wb_drain_banks = wb_q[DRAIN_PIPE].mask;
  assign wb_drain_entry = wb_q[DRAIN_PIPE].index[SB_INDEX_WIDTH-1:0];

  default clocking @(posedge clk_i);
  endclocking

  // verilator lint_off SYNCASYNCNET
  // Assertions are off while the asynchronous reset is asserted
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Arbitration
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_pipe
    logic [PIPE_COUNT+2:0] pipe_select;

    always_comb begin
      pipe_select = {select_fresh[pipe], select_sq[pipe], (pipe == 0) && select_drain, PIPE_COUNT'(0)};
      for (int candidate = 0; candidate < PIPE_COUNT; candidate++) begin
        pipe_select[candidate] = select_lq[candidate][pipe];
      end
    end

    a_one_op_per_pipe :
    assert property ($onehot0(pipe_select));

    a_fresh_starts_or_parks :
    assert property (fresh_live[pipe] |-> (select_fresh[pipe] != (park_lq[pipe] || park_sq[pipe])));

    // A faulting operand parks only on the closed load pipe
    a_park_only_live :
    assert property ((park_lq[pipe] || park_sq[pipe]) |-> fresh_live[pipe]
        && (!fresh_fault[pipe] || ((pipe == LOAD_PIPE) && !top_agu_load_pipe_enable_i)));

    a_park_one_queue :
    assert property (!(park_lq[pipe] && park_sq[pipe]));

    a_fault_takes_pipe :
    assert property (fresh_live[pipe] && fresh_fault[pipe]
        && ((pipe != LOAD_PIPE) || top_agu_load_pipe_enable_i) |-> select_fresh[pipe]);

    a_tag_port_free :
    assert property (agu_dc_tag_read_valid_ag_o[pipe] |-> !dc_agu_tag_block_ag_i[pipe]);

    a_bank_request_on_hit :
    assert property (agu_dc_bank_req_valid_tag_o[pipe] |-> dc_agu_lookup_tag_i[pipe].hit);

    // Stage contents
    a_tag_one_kind :
    assert property ($onehot0(
        {tag_load_valid_q[pipe], tag_store_valid[pipe], (pipe == 0) && tag_drain_valid_q}
    ));

    a_data_one_kind :
    assert property ($onehot0(
        {data_load_valid_q[pipe], data_store_valid[pipe], (pipe == 0) && data_drain_valid_q}
    ));

    // Flush leaves no younger operation behind
    a_flush_tag_load :
    assert property (top_agu_flush_valid_i |=> !(tag_load_valid_q[pipe] && !lq_ptr_older(
        lq_ptr_t'(tag_index[pipe]), $past(top_agu_flush_i.lq_index)
    )));

    a_flush_tag_store :
    assert property (top_agu_flush_valid_i |=> !(tag_store_valid[pipe] && !sq_ptr_older(
        sq_ptr_t'(tag_index[pipe]), $past(top_agu_flush_i.sq_index)
    )));

    a_flush_data_load :
    assert property (top_agu_flush_valid_i |=> !(data_load_valid_q[pipe] && !lq_ptr_older(
        lq_ptr_t'(data_index[pipe]), $past(top_agu_flush_i.lq_index)
    )));

    a_flush_data_store :
    assert property (top_agu_flush_valid_i |=> !(data_store_valid[pipe] && !sq_ptr_older(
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

  // A faulting fresh operand can take the pipe that the older candidate was placed on, and a
  // candidate that is not a plain load may find only the load pipe free
  for (genvar candidate = 1; candidate < PIPE_COUNT; candidate++) begin : g_candidate_order
    logic older_plain;

    assign older_plain = lq_agu_issue_ag_i[candidate-1].info.opcode.op == MEM_LOAD;

    a_lq_replay_order :
    assert property (lq_agu_issue_valid_ag_i[candidate-1] && lq_agu_issue_valid_ag_i[candidate]
        |-> lq_ptr_older(lq_agu_issue_ag_i[candidate-1].index, lq_agu_issue_ag_i[candidate].index));

    a_lq_replay_oldest_first :
    assert property (agu_lq_issue_grant_ag_o[candidate] && lq_agu_issue_valid_ag_i[candidate-1]
        && older_plain && !(|(fresh_live & fresh_fault)) |-> agu_lq_issue_grant_ag_o[candidate-1]);

    // An older candidate is never placed on a higher pipe than a younger one
    a_lq_replay_lower_pipe :
    assert property (agu_lq_issue_grant_ag_o[candidate] && agu_lq_issue_grant_ag_o[candidate-1]
        |-> select_lq[candidate-1] < select_lq[candidate]);
  end

  a_sq_grant_one_pipe :
  assert property ($onehot0(select_sq));

  a_sq_grant_valid :
  assert property (agu_sq_issue_grant_ag_o |-> sq_agu_issue_valid_ag_i);


  // Drains
  a_drain_grant_valid :
  assert property (agu_sb_drain_grant_ag_o |-> sb_agu_drain_valid_ag_i && drain_ready);

  // Drains in flight one behind another never share a bank
  // Load pipe: plain loads only, nothing new while it is turned off
  a_load_pipe_fresh_plain :
  assert property (fresh_live[LOAD_PIPE] |-> (top_agu_issue_ag_i[LOAD_PIPE].target == QUEUE_LQ)
      && (lq_agu_info_ag_i[LOAD_PIPE].opcode.op == MEM_LOAD));

  a_load_pipe_ignores_other :
  assert property (top_agu_issue_valid_ag_i[LOAD_PIPE] &&
      !((top_agu_issue_ag_i[LOAD_PIPE].target == QUEUE_LQ)
      && (lq_agu_info_ag_i[LOAD_PIPE].opcode.op == MEM_LOAD))
      |-> !select_fresh[LOAD_PIPE] && !park_lq[LOAD_PIPE] && !park_sq[LOAD_PIPE]);

  a_load_pipe_no_sq_park :
  assert property (!agu_sq_park_valid_ag_o[LOAD_PIPE]);

  a_load_pipe_no_store :
  assert property (!select_sq[LOAD_PIPE] && !tag_store_valid[LOAD_PIPE]
      && !data_store_valid[LOAD_PIPE] && !wb_store_valid[LOAD_PIPE]
      && !agu_sq_result_valid_wb_o[LOAD_PIPE] && !sb_wb_take[LOAD_PIPE]);

  a_load_pipe_closed :
  assert property (!top_agu_load_pipe_enable_i
      |-> !(ag_load[LOAD_PIPE] && !select_second[LOAD_PIPE]));

  a_load_pipe_closed_parks :
  assert property (!top_agu_load_pipe_enable_i && fresh_live[LOAD_PIPE] |-> park_lq[LOAD_PIPE]);

  a_load_pipe_tag_plain :
  assert property (tag_load_valid_q[LOAD_PIPE] |-> !tag_q[LOAD_PIPE].atomic
      && !tag_q[LOAD_PIPE].store_class && !tag_q[LOAD_PIPE].address_only);

  a_load_pipe_data_plain :
  assert property (data_load_valid_q[LOAD_PIPE] |-> !data_q[LOAD_PIPE].atomic
      && !data_q[LOAD_PIPE].store_class && !data_q[LOAD_PIPE].address_only);

  a_load_pipe_wb_plain :
  assert property (wb_load_valid_q[LOAD_PIPE] |-> !wb_q[LOAD_PIPE].atomic);

  for (genvar candidate = 0; candidate < PIPE_COUNT; candidate++) begin : g_load_pipe_grant
    a_load_pipe_replay_plain :
    assert property (select_lq[candidate][LOAD_PIPE]
        |-> lq_agu_issue_ag_i[candidate].info.opcode.op == MEM_LOAD);
  end

  // Bank yields: the younger of two loads, otherwise the higher pipe
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_yield
    a_yield_not_self :
    assert property (!agu_dc_bank_req_tag_o[pipe].yields[pipe]);

    for (genvar other = pipe + 1; other < PIPE_COUNT; other++) begin : g_other
      logic both_loads;
      logic other_older;

      assign both_loads = tag_load_valid_q[pipe] && tag_load_valid_q[other];
      assign other_older = lq_ptr_older(lq_ptr_t'(tag_q[other].index), lq_ptr_t'(tag_q[pipe].index));

      a_yield_one_way :
      assert property (agu_dc_bank_req_tag_o[pipe].yields[other]
          != agu_dc_bank_req_tag_o[other].yields[pipe]);

      a_yield_by_age :
      assert property (agu_dc_bank_req_tag_o[other].yields[pipe] == !(both_loads && other_older));
    end
  end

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
    .top_agu_load_pipe_enable_i,
    .top_agu_issue_valid_ag_i,
    .top_agu_issue_ag_i,
    .lq_agu_info_ag_i,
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
    .agu_dc_bank_req_tag_o,
    .agu_sq_park_valid_ag_o,
    .fresh_live(u_slot.fresh_live),
    .fresh_fault(u_slot.fresh_fault),
    .select_fresh(u_slot.select_fresh),
    .select_sq(u_slot.select_sq),
    .select_lq(u_slot.select_lq),
    .select_drain(u_slot.select_drain),
    .select_second(u_slot.select_second),
    .ag_load(u_slot.ag_load),
    .drain_ready(u_slot.drain_ready),
    .drain_overdue(u_slot.drain_wait_count_q == u_slot.DRAIN_WAIT_LIMIT),
    .tag_load_valid_q(u_tag.tag_load_valid_q),
    .tag_store_valid(u_tag.tag_store_valid),
    .tag_drain_valid_q(u_tag.tag_drain_valid_q),
    .tag_q(u_tag.tag_q),
    .data_load_valid_q(u_data.data_load_valid_q),
    .data_store_valid(u_data.data_store_valid),
    .data_drain_valid_q(u_data.data_drain_valid_q),
    .data_q(u_data.data_q),
    .data_lone(u_data.data_lone),
    .wb_load_valid_q(u_wb.wb_load_valid_q),
    .wb_store_valid(u_wb.wb_store_valid),
    .wb_drain_valid_q(u_wb.wb_drain_valid_q),
    .wb_q(u_wb.wb_q),
    .sb_agu_drain_head_i,
    .sb_wb_take(u_wb.sb_wb_take)
);
