// Data cache checker

module rdl_dc_checker
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [PIPE_COUNT-1:0] dc_agu_tag_block_ag_o,
    input logic [PIPE_COUNT-1:0] agu_dc_tag_read_valid_ag_i,
    input logic [PIPE_COUNT-1:0][WAY_COUNT-1:0] hit_ways_tag,
    input logic [PIPE_COUNT-1:0] agu_dc_bank_req_valid_tag_i,
    input dc_bank_req_t [PIPE_COUNT-1:0] agu_dc_bank_req_tag_i,
    input logic [PIPE_COUNT-1:0] dc_agu_bank_grant_tag_o,
    input logic [BANK_COUNT-1:0] bank_busy_tag,
    input logic agu_dc_drain_write_valid_wb_i,
    input dc_drain_write_t agu_dc_drain_write_wb_i,

    input logic drain_valid_data_q,
    input logic [SET_INDEX_WIDTH+WAY_INDEX_WIDTH+BANK_COUNT-1:0] drain_data_q,
    input logic drain_valid_wb_q,
    input logic [SET_INDEX_WIDTH+WAY_INDEX_WIDTH+BANK_COUNT-1:0] drain_wb_q,

    input logic mshr_dc_line_valid_i,
    input dc_line_req_t mshr_dc_line_i,
    input logic dc_mshr_line_ready_o,
    input logic line_accept,
    input logic line_bank_access,
    input logic fill_tag_valid_q,
    input logic [SET_INDEX_WIDTH+WAY_INDEX_WIDTH+TAG_WIDTH+$bits(mesi_e)-1:0] fill_tag_q,
    input logic dc_mshr_line_resp_valid_o,
    input logic dc_mshr_line_done_o,
    input logic dc_mshr_victim_valid_o,
    input logic [WAY_COUNT-1:0] victim_exclude,
    input way_index_t dc_mshr_victim_way_o,
    input mesi_e dc_mshr_victim_state_o,

    input set_index_t mshr_dc_victim_set_i,
    input mesi_e [WAY_COUNT-1:0] state_q[SET_COUNT],
    input logic snoop_busy,
    input logic snoop_slot_q,
    input logic snoop_state_write,
    input logic snoop_read_q,
    input logic snoop_result_valid_q,
    input logic evict_resp_valid_q,
    input logic start_fire,
    input dc_drain_start_t sb_dc_drain_start_i,
    input logic read_valid,
    input logic read_fits,
    input logic read_reserve,
    input logic read_grant,
    input logic [BANK_COUNT-1:0] read_banks,
    input set_index_t read_set,
    input way_index_t read_way,
    input logic write_valid,
    input logic [BANK_COUNT-1:0] write_banks,
    input set_index_t write_set,
    input way_index_t write_way,
    input logic snoop_compare_q,
    input logic [PIPE_COUNT-1:0][BANK_COUNT-1:0] agu_dc_bank_hint_tag_i,
    input set_index_t [PIPE_COUNT-1:0] tag_set_tag_q,
    input cache_tag_t [PIPE_COUNT-1:0][WAY_COUNT-1:0] tags_tag,
    input logic [$clog2(PIPE_COUNT)-1:0] side_copy_q,
    input logic top_dc_load_pipe_enable_i,
    input set_index_t snoop_set,
    input logic snoop_second_q,
    input logic [BEAT_COUNT-1:0] coh_dc_snoop_data_wait_i
);

  typedef struct packed {
    set_index_t set;
    way_index_t way;
    logic [BANK_COUNT-1:0] banks;
  } drain_view_t;

  typedef struct packed {
    set_index_t set;
    way_index_t way;
    cache_tag_t tag;
    mesi_e state;
  } fill_view_t;

  drain_view_t drain_data;
  drain_view_t drain_wb;
  fill_view_t fill_tag;
  logic [BANK_COUNT-1:0] granted_banks[PIPE_COUNT];
  logic [BANK_COUNT-1:0] granted_any;
  logic [PIPE_COUNT-1:0] drain_granted;
  logic [BANK_COUNT-1:0] drain_write_banks;
  logic [1:0] drain_request_count;
  logic fill_duplicate;
  logic reset_active;

  // Shadow of the tags written by fills
  cache_tag_t shadow_tag_q[SET_COUNT][WAY_COUNT];

  assign drain_data = drain_view_t'(drain_data_q);
  assign drain_wb   = drain_view_t'(drain_wb_q);
  assign fill_tag   = fill_view_t'(fill_tag_q);

  // Banks taken in TAG
  always_comb begin
    drain_request_count = '0;
    granted_any = '0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      granted_banks[pipe] = dc_agu_bank_grant_tag_o[pipe] ? agu_dc_bank_req_tag_i[pipe].banks : '0;
      granted_any |= granted_banks[pipe];
      drain_granted[pipe] = dc_agu_bank_grant_tag_o[pipe] && agu_dc_bank_req_tag_i[pipe].drain;
      if (agu_dc_bank_req_valid_tag_i[pipe] && agu_dc_bank_req_tag_i[pipe].drain) begin
        drain_request_count = drain_request_count + 1'b1;
      end
    end
    drain_write_banks = agu_dc_drain_write_valid_wb_i ? agu_dc_drain_write_wb_i.banks : '0;
  end

  always_ff @(posedge clk_i) begin
    if (fill_tag_valid_q) begin
      shadow_tag_q[fill_tag.set][fill_tag.way] <= fill_tag.tag;
    end
  end

  // Another valid way of the set already holds the filled tag
  always_comb begin
    fill_duplicate = 1'b0;
    for (int way = 0; way < WAY_COUNT; way++) begin
      if ((way_index_t'(way) != fill_tag.way) && (state_q[fill_tag.set][way] != MESI_I) &&
          (shadow_tag_q[fill_tag.set][way] == fill_tag.tag)) begin
        fill_duplicate = 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  assign reset_active = !rst_ni;

  default disable iff (reset_active);

  // Tag ports
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_pipe
    a_no_read_while_blocked :
    assert property (dc_agu_tag_block_ag_o[pipe] |-> !agu_dc_tag_read_valid_ag_i[pipe]);

    a_hit_way_one_hot :
    assert property ($past(agu_dc_tag_read_valid_ag_i[pipe]) |-> $onehot0(hit_ways_tag[pipe]));

    a_load_one_bank :
    assert property (agu_dc_bank_req_valid_tag_i[pipe] && !agu_dc_bank_req_tag_i[pipe].drain |->
        $onehot(
        agu_dc_bank_req_tag_i[pipe].banks
    ));

    a_request_in_hint :
    assert property (agu_dc_bank_req_valid_tag_i[pipe] |->
        ((agu_dc_bank_req_tag_i[pipe].banks & ~agu_dc_bank_hint_tag_i[pipe]) == '0));

    a_grant_has_request :
    assert property (dc_agu_bank_grant_tag_o[pipe] |-> agu_dc_bank_req_valid_tag_i[pipe]);

    a_grant_free_banks :
    assert property ((granted_banks[pipe] & bank_busy_tag) == '0);

    // A request that names no bank, the store buffer head's way lookup, takes nothing from
    // anyone, so only a line request or a snoop may hold it back
    a_empty_request_granted :
    assert property (agu_dc_bank_req_valid_tag_i[pipe] &&
        (agu_dc_bank_req_tag_i[pipe].banks == '0) &&
        !(agu_dc_bank_req_tag_i[pipe].drain && (mshr_dc_line_valid_i || snoop_busy)) |->
        dc_agu_bank_grant_tag_o[pipe]);
  end

  // Bank arbitration
  // Grants are decided by age: a load never takes a bank that an older load in another pipe
  // asks for in the same cycle, and no bank is read by two pipes.
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_pair
    for (genvar other = 0; other < PIPE_COUNT; other++) begin : g_other
      if (other != pipe) begin : g_distinct
        a_bank_one_reader :
        assert property ((granted_banks[pipe] & granted_banks[other]) == '0);

        a_older_load_first :
        assert property (dc_agu_bank_grant_tag_o[pipe] && !agu_dc_bank_req_tag_i[pipe].drain &&
            agu_dc_bank_req_valid_tag_i[other] && !agu_dc_bank_req_tag_i[other].drain &&
            ((agu_dc_bank_req_tag_i[pipe].banks & agu_dc_bank_req_tag_i[other].banks) != '0)
            |-> !agu_dc_bank_req_tag_i[pipe].yields[other]);

        // The AGU orders every pair of loads one way
        a_yields_one_way :
        assert property (agu_dc_bank_req_valid_tag_i[pipe] && !agu_dc_bank_req_tag_i[pipe].drain &&
            agu_dc_bank_req_valid_tag_i[other] && !agu_dc_bank_req_tag_i[other].drain |->
            (agu_dc_bank_req_tag_i[pipe].yields[other] !=
             agu_dc_bank_req_tag_i[other].yields[pipe]));
      end
    end
  end

  // The oldest of the loads in TAG gets its bank unless something outside the pipes holds it
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_oldest
    logic oldest;

    always_comb begin
      oldest = agu_dc_bank_req_valid_tag_i[pipe] && !agu_dc_bank_req_tag_i[pipe].drain;
      for (int other = 0; other < PIPE_COUNT; other++) begin
        if ((other != pipe) && ((agu_dc_bank_hint_tag_i[other] &
                                 agu_dc_bank_req_tag_i[pipe].banks) != '0)) begin
          oldest &= !agu_dc_bank_req_tag_i[pipe].yields[other] &&
              agu_dc_bank_req_tag_i[other].yields[pipe] && !agu_dc_bank_req_tag_i[other].drain;
        end
      end
    end

    a_oldest_load_wins :
    assert property (oldest && ((agu_dc_bank_req_tag_i[pipe].banks & bank_busy_tag) == '0) &&
        !(read_grant && ((agu_dc_bank_req_tag_i[pipe].banks & read_banks) != '0)) |->
        dc_agu_bank_grant_tag_o[pipe]);
  end

  // Snoops own the line slot, the state write port and every bank when they need them
  a_snoop_no_drain_grant :
  assert property (snoop_busy |-> (drain_granted == '0));

  a_snoop_slot_alone :
  assert property (snoop_slot_q |-> !line_accept);

  a_snoop_state_write_alone :
  assert property (snoop_state_write |-> !fill_tag_valid_q && !line_accept &&
      !agu_dc_drain_write_valid_wb_i);

  a_snoop_read_alone :
  assert property (snoop_read_q || snoop_second_q || (coh_dc_snoop_data_wait_i != '0) |->
      !line_bank_access && !agu_dc_drain_write_valid_wb_i && !dc_mshr_line_ready_o &&
      !write_valid && !read_grant);

  // The banks of a snoop beat stay idle until the agent has taken the beat
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_snoop_bank
    localparam int unsigned BEAT = bank / (BANK_COUNT / BEAT_COUNT);

    a_snoop_beat_banks_idle :
    assert property (coh_dc_snoop_data_wait_i[BEAT] |-> !granted_any[bank]);
  end

  // Tag copies: snoops and evictions read the load pipe's copy, or pipe 0's while it is off
  a_side_copy :
  assert property (snoop_slot_q |-> (side_copy_q == ($past(
      top_dc_load_pipe_enable_i
  ) ? ($clog2(
      PIPE_COUNT
  ))'(LOAD_PIPE) : '0)));

  a_fill_writes_every_copy :
  assert property (fill_tag_valid_q |-> (dc_agu_tag_block_ag_o == '1));

  // Every copy holds the tags the fills wrote, so the copies are equal after each write
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_copy
    for (genvar way = 0; way < WAY_COUNT; way++) begin : g_way
      a_pipe_copy_tag :
      assert property ($past(
          agu_dc_tag_read_valid_ag_i[pipe]
      ) && (state_q[tag_set_tag_q[pipe]][way] != MESI_I) |->
          (tags_tag[pipe][way] == shadow_tag_q[tag_set_tag_q[pipe]][way]));

      a_snoop_copy_tag :
      assert property (snoop_compare_q && (side_copy_q == ($clog2(
          PIPE_COUNT
      ))'(pipe)) && (state_q[snoop_set][way] != MESI_I) |->
          (tags_tag[pipe][way] == shadow_tag_q[snoop_set][way]));
    end
  end

  // One way drop a cycle covers every report
  a_drop_one_source :
  assert property (evict_resp_valid_q |-> !snoop_state_write && !fill_tag_valid_q);

  a_line_gone_one_source :
  assert property (!(snoop_result_valid_q && evict_resp_valid_q));

  a_no_grant_in_line_slot :
  assert property (dc_mshr_line_ready_o |-> (dc_agu_bank_grant_tag_o == '0));

  a_drain_write_not_read :
  assert property ((granted_any & drain_write_banks) == '0);

  a_line_access_alone :
  assert property (line_bank_access |-> !agu_dc_drain_write_valid_wb_i &&
      (dc_agu_bank_grant_tag_o == '0));

  // Drains
  // The drain merges the bank outputs it read, so nothing else may use its banks in DATA
  a_drain_banks_idle_in_data :
  assert property (drain_valid_data_q |->
      (((granted_any & drain_data.banks) == '0) &&
      !line_bank_access && !snoop_read_q));

  a_one_drain_request :
  assert property (drain_request_count <= 2'd1);

  // Drains follow one another, one per stage, on banks of their own
  a_drains_apart :
  assert property (drain_valid_data_q && drain_valid_wb_q |->
      ((drain_data.banks & drain_wb.banks) == '0));

  a_drain_write_tracked :
  assert property (agu_dc_drain_write_valid_wb_i |-> drain_valid_wb_q &&
      (agu_dc_drain_write_wb_i.set == drain_wb.set) &&
      (agu_dc_drain_write_wb_i.way == drain_wb.way) &&
      (agu_dc_drain_write_wb_i.banks == drain_wb.banks));

  a_drain_banks_kept :
  assert property (drain_valid_data_q |=> drain_valid_wb_q && (drain_wb.banks == $past(
      drain_data.banks
  )));

  a_drain_line_valid :
  assert property (agu_dc_drain_write_valid_wb_i |->
      (state_q[agu_dc_drain_write_wb_i.set][agu_dc_drain_write_wb_i.way] inside {MESI_E, MESI_M}));

  // Drain pipeline beside the pipes
  // A started drain owns its line in M and its banks, and no snoop or line operation meets it
  a_drain_start_owned :
  assert property (start_fire |->
      (state_q[sb_dc_drain_start_i.set][sb_dc_drain_start_i.way] inside {MESI_E, MESI_M}));
  a_drain_read_owned :
  assert property (read_valid |-> (state_q[read_set][read_way] == MESI_M));
  a_drain_write_owned :
  assert property (write_valid |-> (state_q[write_set][write_way] == MESI_M));
  a_drain_read_banks_free :
  assert property (read_grant |-> read_valid &&
      (((granted_any | drain_write_banks) & read_banks) == '0) &&
      !(write_valid && ((write_banks & read_banks) != '0)) && !line_bank_access && !snoop_read_q);
  a_drain_write_banks_free :
  assert property (write_valid |->
      (((granted_any | drain_write_banks) & write_banks) == '0) &&
      !line_bank_access && !snoop_read_q);
  a_drain_write_after_read :
  assert property (write_valid |-> $past(read_grant));
  a_drain_alone :
  assert property (read_valid || write_valid || start_fire |->
      !snoop_slot_q && !snoop_compare_q && !snoop_read_q && !line_accept && !fill_tag_valid_q);
  a_drain_not_victim :
  assert property (dc_mshr_victim_valid_o |->
      !(read_valid && (read_set == mshr_dc_victim_set_i) && (read_way == dc_mshr_victim_way_o)) &&
      !(write_valid && (write_set == mshr_dc_victim_set_i) && (write_way == dc_mshr_victim_way_o)));

  // Line operations
  a_line_request_held :
  assert property (mshr_dc_line_valid_i && !dc_mshr_line_ready_o |=>
      mshr_dc_line_valid_i && $stable(
      mshr_dc_line_i
  ));

  a_line_op_known :
  assert property (mshr_dc_line_valid_i |-> (mshr_dc_line_i.op inside {LINE_EVICT, LINE_FILL,
      LINE_UPGRADE}));

  a_fill_not_drain_way :
  assert property (line_accept && (mshr_dc_line_i.op == LINE_FILL) |->
      !(drain_valid_data_q && (drain_data.set == mshr_dc_line_i.set) &&
        (drain_data.way == mshr_dc_line_i.way)) &&
      !(drain_valid_wb_q && (drain_wb.set == mshr_dc_line_i.set) &&
        (drain_wb.way == mshr_dc_line_i.way)));

  // An upgrade answered with data refills its own S copy in place
  a_fill_into_invalid :
  assert property (line_accept && (mshr_dc_line_i.op == LINE_FILL) |->
      (state_q[mshr_dc_line_i.set][mshr_dc_line_i.way] == MESI_I) ||
      ((state_q[mshr_dc_line_i.set][mshr_dc_line_i.way] == MESI_S) &&
       (mshr_dc_line_i.state == MESI_M)));

  a_fill_state_valid :
  assert property (line_accept && (mshr_dc_line_i.op == LINE_FILL) |->
      (mshr_dc_line_i.state != MESI_I));

  a_upgrade_from_shared :
  assert property (line_accept && (mshr_dc_line_i.op == LINE_UPGRADE) |->
      (state_q[mshr_dc_line_i.set][mshr_dc_line_i.way] == MESI_S));

  a_fill_tag_state :
  assert property (fill_tag_valid_q |-> (fill_tag.state != MESI_I));

  a_fill_tag_unique :
  assert property (fill_tag_valid_q |-> !fill_duplicate);

  a_evict_response :
  assert property (line_accept && (mshr_dc_line_i.op == LINE_EVICT) |=> dc_mshr_line_resp_valid_o);

  a_fill_done :
  assert property (line_accept && (mshr_dc_line_i.op == LINE_FILL) |=> ##1 dc_mshr_line_done_o);

  a_upgrade_done :
  assert property (line_accept && (mshr_dc_line_i.op == LINE_UPGRADE) |=> dc_mshr_line_done_o);

  // Victim choice
  a_victim_allowed :
  assert property (dc_mshr_victim_valid_o |-> !victim_exclude[dc_mshr_victim_way_o]);

  a_victim_state :
  assert property (dc_mshr_victim_valid_o |->
      (dc_mshr_victim_state_o == state_q[mshr_dc_victim_set_i][dc_mshr_victim_way_o]));

  a_victim_none_left :
  assert property (!dc_mshr_victim_valid_o |-> (victim_exclude == '1));

endmodule

bind rdl_dc rdl_dc_checker u_rdl_dc_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .dc_agu_tag_block_ag_o(dc_agu_tag_block_ag_o),
    .agu_dc_tag_read_valid_ag_i(agu_dc_tag_read_valid_ag_i),
    .hit_ways_tag(hit_ways_tag),
    .agu_dc_bank_req_valid_tag_i(agu_dc_bank_req_valid_tag_i),
    .agu_dc_bank_req_tag_i(agu_dc_bank_req_tag_i),
    .dc_agu_bank_grant_tag_o(dc_agu_bank_grant_tag_o),
    .bank_busy_tag(bank_busy_tag),
    .agu_dc_drain_write_valid_wb_i(agu_dc_drain_write_valid_wb_i),
    .agu_dc_drain_write_wb_i(agu_dc_drain_write_wb_i),
    .drain_valid_data_q(drain_valid_data_q),
    .drain_data_q(drain_data_q),
    .drain_valid_wb_q(drain_valid_wb_q),
    .drain_wb_q(drain_wb_q),
    .mshr_dc_line_valid_i(mshr_dc_line_valid_i),
    .mshr_dc_line_i(mshr_dc_line_i),
    .dc_mshr_line_ready_o(dc_mshr_line_ready_o),
    .line_accept(line_accept),
    .line_bank_access(line_bank_access),
    .fill_tag_valid_q(fill_tag_valid_q),
    .fill_tag_q(fill_tag_q),
    .dc_mshr_line_resp_valid_o(dc_mshr_line_resp_valid_o),
    .dc_mshr_line_done_o(dc_mshr_line_done_o),
    .dc_mshr_victim_valid_o(dc_mshr_victim_valid_o),
    .victim_exclude(victim_exclude),
    .dc_mshr_victim_way_o(dc_mshr_victim_way_o),
    .dc_mshr_victim_state_o(dc_mshr_victim_state_o),
    .mshr_dc_victim_set_i(mshr_dc_victim_set_i),
    .state_q(state_q),
    .snoop_busy(snoop_busy),
    .snoop_slot_q(snoop_slot_q),
    .snoop_state_write(snoop_state_write),
    .snoop_read_q(snoop_read_q),
    .snoop_result_valid_q(snoop_result_valid_q),
    .evict_resp_valid_q(evict_resp_valid_q),
    .start_fire(start_fire),
    .sb_dc_drain_start_i(sb_dc_drain_start_i),
    .read_valid(read_valid),
    .read_fits(read_fits),
    .read_reserve(read_reserve),
    .read_grant(read_grant),
    .read_banks(read_banks),
    .read_set(read_set),
    .read_way(read_way),
    .write_valid(write_valid),
    .write_banks(write_banks),
    .write_set(write_set),
    .write_way(write_way),
    .snoop_compare_q(snoop_compare_q),
    .agu_dc_bank_hint_tag_i(agu_dc_bank_hint_tag_i),
    .tag_set_tag_q(tag_set_tag_q),
    .tags_tag(tags_tag),
    .side_copy_q(side_copy_q),
    .top_dc_load_pipe_enable_i(top_dc_load_pipe_enable_i),
    .snoop_set(snoop_set),
    .snoop_second_q(snoop_second_q),
    .coh_dc_snoop_data_wait_i(coh_dc_snoop_data_wait_i)
);
