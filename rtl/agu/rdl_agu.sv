// Address pipes

module rdl_agu
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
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
    output logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb_o,
    output lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb_o,
    output logic [PIPE_COUNT-1:0] agu_lq_held_valid_wb_o,
    output lq_ptr_t [PIPE_COUNT-1:0] agu_lq_part_index_data_o,
    input logic [PIPE_COUNT-1:0] lq_agu_part_data_i,
    input data_t [PIPE_COUNT-1:0] lq_agu_part_lanes_data_i,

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
    output store_way_t [PIPE_COUNT-1:0] agu_sq_way_wb_o,
    input logic sq_agu_oldest_unknown_valid_i,
    input sq_ptr_t sq_agu_oldest_unknown_i,
    input logic [1:0] sq_agu_cross_free_i,
    input sq_ptr_t sq_agu_retire_ptr_i,
    input logic [SIDE_INDEX_WIDTH:0] lq_agu_cross_free_i,
    input logic lq_agu_oldest_load_valid_i,
    input lq_ptr_t lq_agu_oldest_load_i,

    // Barriers to younger operations
    input logic lq_agu_load_barrier_valid_i,
    input lq_ptr_t lq_agu_load_barrier_i,
    input logic lq_agu_sfence_valid_i,
    input lq_ptr_t lq_agu_sfence_lq_i,
    input sq_ptr_t lq_agu_sfence_sq_i,
    input logic sb_agu_fence_active_i,

    // Forwarding lookups
    output logic [PIPE_COUNT-1:0] agu_fwd_valid_tag_o,
    output fwd_req_t [PIPE_COUNT-1:0] agu_fwd_tag_o,
    input fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_i,
    input fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data_i,

    // Store buffer drains
    input logic sb_agu_drain_valid_ag_i,
    input logic sb_agu_drain_urgent_ag_i,
    input sb_drain_req_t sb_agu_drain_ag_i,
    output logic agu_sb_drain_grant_ag_o,
    output logic agu_sb_drain_result_valid_wb_o,
    output sb_drain_result_t agu_sb_drain_result_wb_o,
    input sb_index_t sb_agu_drain_head_i,
    output store_way_t agu_sb_drain_way_wb_o,

    // Translation
    output logic   [PIPE_COUNT-1:0] agu_tlb_lookup_valid_ag_o,
    output addr_t  [PIPE_COUNT-1:0] agu_tlb_lookup_addr_ag_o,
    output logic   [PIPE_COUNT-1:0] agu_tlb_lookup_store_ag_o,
    output logic   [PIPE_COUNT-1:0] agu_tlb_lookup_physical_ag_o,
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
    output logic [PIPE_COUNT-1:0][BANK_COUNT-1:0] agu_dc_bank_hint_tag_o,
    input logic [PIPE_COUNT-1:0] dc_agu_bank_grant_tag_i,
    input data_t [PIPE_COUNT-1:0] dc_agu_read_data_i,
    output logic agu_dc_drain_write_valid_wb_o,
    output dc_drain_write_t agu_dc_drain_write_wb_o,
    input dc_way_drop_t dc_way_drop_i,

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

  // Stage links
  logic [PIPE_COUNT-1:0] ag_load;
  logic [ADDR_PIPE_COUNT-1:0] ag_store;
  logic [PIPE_COUNT-1:0] ag_second_part;
  logic ag_drain;
  tag_stage_t [PIPE_COUNT-1:0] ag_stage;

  logic [PIPE_COUNT-1:0] tag_load_live;
  logic [PIPE_COUNT-1:0] tag_store_live;
  logic tag_drain_valid;
  data_stage_t [PIPE_COUNT-1:0] tag_next;

  logic [PIPE_COUNT-1:0] data_load_live;
  logic [PIPE_COUNT-1:0] data_store_live;
  logic data_drain_valid;
  logic [PIPE_COUNT-1:0] data_port_valid;
  wb_stage_t [PIPE_COUNT-1:0] data_next;

  logic [PIPE_COUNT-1:0] wb_load_valid;
  logic [PIPE_COUNT-1:0] wb_store_valid;
  wb_stage_t [PIPE_COUNT-1:0] wb_stage;

  logic drain_busy;

  logic [MARK_STAGE_COUNT-1:0][PIPE_COUNT-1:0] stage_line_valid;
  line_addr_t [MARK_STAGE_COUNT-1:0][PIPE_COUNT-1:0] stage_line;
  logic [MARK_STAGE_COUNT-1:0][PIPE_COUNT-1:0] stage_line_mark;

  // Hold a drain back while an earlier one in TAG or DATA will still reserve one of its banks
  assign drain_busy = (tag_drain_valid
      && ((tag_next[DRAIN_PIPE].mask & sb_agu_drain_ag_i.banks) != '0))
      || (data_drain_valid && ((data_next[DRAIN_PIPE].mask & sb_agu_drain_ag_i.banks) != '0));

  // AG
  rdl_agu_slot u_slot (
      .clk_i,
      .rst_ni,
      .top_agu_issue_valid_ag_i,
      .top_agu_issue_ag_i,
      .top_agu_xlate_ctx_i,
      .top_agu_flush_valid_i,
      .top_agu_flush_i,
      .top_agu_load_pipe_enable_i,
      .agu_lq_info_index_ag_o,
      .lq_agu_info_ag_i,
      .lq_agu_issue_valid_ag_i,
      .lq_agu_issue_ag_i,
      .agu_lq_issue_grant_ag_o,
      .agu_lq_park_valid_ag_o,
      .agu_lq_park_ag_o,
      .lq_agu_color_ag_i,
      .lq_agu_color_held_ag_i,
      .mdp_agu_color_enable_i,
      .mdp_agu_global_color_i,
      .agu_mdp_idle_slots_ag_o,
      .agu_sq_info_index_ag_o,
      .sq_agu_info_ag_i,
      .sq_agu_issue_valid_ag_i,
      .sq_agu_issue_ag_i,
      .agu_sq_issue_grant_ag_o,
      .agu_sq_park_valid_ag_o,
      .agu_sq_park_ag_o,
      .sq_agu_oldest_unknown_valid_i,
      .sq_agu_oldest_unknown_i,
      .lq_agu_load_barrier_valid_i,
      .lq_agu_load_barrier_i,
      .lq_agu_sfence_valid_i,
      .lq_agu_sfence_lq_i,
      .lq_agu_sfence_sq_i,
      .sb_agu_fence_active_i,
      .sb_agu_drain_valid_ag_i,
      .sb_agu_drain_urgent_ag_i,
      .sb_agu_drain_ag_i,
      .agu_sb_drain_grant_ag_o,
      .drain_busy_i(drain_busy),
      .dc_agu_tag_block_ag_i,
      .agu_dc_tag_read_valid_ag_o,
      .agu_dc_tag_read_set_ag_o,
      .agu_tlb_lookup_valid_ag_o,
      .agu_tlb_lookup_addr_ag_o,
      .agu_tlb_lookup_store_ag_o,
      .agu_tlb_lookup_physical_ag_o,
      .ag_load_o(ag_load),
      .ag_second_part_o(ag_second_part),
      .ag_store_o(ag_store),
      .ag_drain_o(ag_drain),
      .ag_stage_o(ag_stage)
  );

  // TAG
  rdl_agu_tag u_tag (
      .clk_i,
      .rst_ni,
      .ag_load_i(ag_load),
      .ag_store_i(ag_store),
      .ag_drain_i(ag_drain),
      .ag_stage_i(ag_stage),
      .ag_second_part_i(ag_second_part),
      .top_agu_flush_valid_i,
      .top_agu_flush_i,
      .tlb_agu_paddr_tag_i,
      .tlb_agu_fault_tag_i,
      .tlb_agu_miss_tag_i,
      .agu_dc_lookup_tag_tag_o,
      .dc_agu_lookup_tag_i,
      .agu_dc_bank_req_valid_tag_o,
      .agu_dc_bank_req_tag_o,
      .agu_dc_bank_hint_tag_o,
      .dc_agu_bank_grant_tag_i,
      .agu_fwd_valid_tag_o,
      .agu_fwd_tag_o,
      .wb_store_valid_i(wb_store_valid),
      .wb_stage_i(wb_stage),
      .line_valid_o(stage_line_valid[MARK_TAG]),
      .line_o(stage_line[MARK_TAG]),
      .line_mark_i(stage_line_mark[MARK_TAG]),
      .tag_load_live_o(tag_load_live),
      .tag_store_live_o(tag_store_live),
      .tag_drain_valid_o(tag_drain_valid),
      .tag_next_o(tag_next)
  );

  // DATA
  rdl_agu_data u_data (
      .clk_i,
      .rst_ni,
      .tag_load_live_i(tag_load_live),
      .tag_store_live_i(tag_store_live),
      .tag_drain_valid_i(tag_drain_valid),
      .tag_next_i(tag_next),
      .top_agu_flush_valid_i,
      .top_agu_flush_i,
      .tlb_agu_pmp_fault_data_i,
      .dc_agu_read_data_i,
      .sq_agu_fwd_data_i,
      .sb_agu_fwd_data_i,
      .agu_mshr_req_valid_data_o,
      .agu_mshr_req_data_o,
      .mshr_agu_resp_data_i,
      .line_valid_o(stage_line_valid[MARK_DATA]),
      .line_o(stage_line[MARK_DATA]),
      .line_mark_i(stage_line_mark[MARK_DATA]),
      .sq_agu_cross_free_i,
      .sq_agu_retire_ptr_i,
      .lq_agu_cross_free_i,
      .lq_agu_oldest_load_valid_i,
      .lq_agu_oldest_load_i,
      .wb_load_valid_i(wb_load_valid),
      .wb_store_valid_i(wb_store_valid),
      .wb_stage_i(wb_stage),
      .wb_line_mark_i(stage_line_mark[MARK_WB]),
      .agu_lq_part_index_data_o,
      .lq_agu_part_data_i,
      .lq_agu_part_lanes_data_i,
      .data_load_live_o(data_load_live),
      .data_store_live_o(data_store_live),
      .data_drain_valid_o(data_drain_valid),
      .data_port_valid_o(data_port_valid),
      .data_next_o(data_next)
  );

  // WB
  rdl_agu_wb u_wb (
      .clk_i,
      .rst_ni,
      .data_load_live_i(data_load_live),
      .data_store_live_i(data_store_live),
      .data_drain_valid_i(data_drain_valid),
      .data_port_valid_i(data_port_valid),
      .data_next_i(data_next),
      .agu_lq_result_valid_wb_o,
      .agu_lq_result_wb_o,
      .agu_lq_held_valid_wb_o,
      .agu_sq_result_valid_wb_o,
      .agu_sq_result_wb_o,
      .agu_sb_drain_result_valid_wb_o,
      .agu_sb_drain_result_wb_o,
      .sb_agu_drain_head_i,
      .agu_dc_drain_write_valid_wb_o,
      .agu_dc_drain_write_wb_o,
      .sb_agu_wb_valid_i,
      .sb_agu_wb_i,
      .agu_sb_wb_ready_o,
      .agu_top_wb_valid_o,
      .agu_top_wb_o,
      .line_valid_o(stage_line_valid[MARK_WB]),
      .line_o(stage_line[MARK_WB]),
      .line_mark_i(stage_line_mark[MARK_WB]),
      .second_line_valid_o(stage_line_valid[MARK_WB_SECOND]),
      .second_line_o(stage_line[MARK_WB_SECOND]),
      .second_line_mark_i(stage_line_mark[MARK_WB_SECOND]),
      .wb_load_valid_o(wb_load_valid),
      .wb_store_valid_o(wb_store_valid),
      .wb_stage_o(wb_stage)
  );

  // Carry the way a store or a head lookup found in E or M, dropping it on a matching report
  // A store reads the tags only when its port is free, and a store whose parts lie in two lines
  // keeps no way, because one way field cannot name both lines. The load pipe carries no store,
  // so it keeps no way and its port is tied off.
  localparam byte_mask_t FULL_MASK = '1;

  logic [ADDR_PIPE_COUNT-1:0] way_read_tag_q;
  logic [ADDR_PIPE_COUNT-1:0] way_known_tag;
  logic [ADDR_PIPE_COUNT-1:0] way_known_data_q;
  logic [ADDR_PIPE_COUNT-1:0] way_known_data;
  logic [ADDR_PIPE_COUNT-1:0] way_known_wb_q;
  logic [ADDR_PIPE_COUNT-1:0] way_known_wb;

  function automatic logic way_dropped(dc_way_drop_t drop, set_index_t set, way_index_t way);
    return drop.valid && (drop.set == set) && (drop.way == way);
  endfunction

  for (genvar pipe = 0; pipe < ADDR_PIPE_COUNT; pipe++) begin : g_way
    logic tag_carries;
    logic data_carries;
    logic line_cross;

    assign tag_carries = tag_store_live[pipe] || ((pipe == DRAIN_PIPE) && tag_drain_valid);
    assign data_carries = data_store_live[pipe] || ((pipe == DRAIN_PIPE) && data_drain_valid);

    assign way_known_tag[pipe] = way_read_tag_q[pipe] && tag_next[pipe].lookup.hit && state_owned(
        tag_next[pipe].lookup.state
    ) && !way_dropped(
        dc_way_drop_i,
        tag_next[pipe].vaddr[LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH],
        tag_next[pipe].lookup.way
    );
    assign way_known_data[pipe] = way_known_data_q[pipe] && !way_dropped(
        dc_way_drop_i,
        data_next[pipe].paddr[LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH],
        data_next[pipe].way
    );

    assign line_cross = (&wb_stage[pipe].paddr[LINE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH])
        && ((wb_stage[pipe].mask & ~(FULL_MASK << wb_stage[pipe].paddr[DW_OFFSET_WIDTH-1:0])) != '0);
    assign way_known_wb[pipe] = way_known_wb_q[pipe] && !way_dropped(
        dc_way_drop_i, wb_stage[pipe].paddr[LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH], wb_stage[pipe].way
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        way_read_tag_q[pipe]   <= 1'b0;
        way_known_data_q[pipe] <= 1'b0;
        way_known_wb_q[pipe]   <= 1'b0;
      end else begin
        way_read_tag_q[pipe]   <= agu_dc_tag_read_valid_ag_o[pipe];
        way_known_data_q[pipe] <= tag_carries && way_known_tag[pipe];
        way_known_wb_q[pipe]   <= data_carries && way_known_data[pipe];
      end
    end

    assign agu_sq_way_wb_o[pipe] = '{
            known: way_known_wb[pipe] && !line_cross,
            way: wb_stage[pipe].way
        };
  end

  for (genvar pipe = ADDR_PIPE_COUNT; pipe < PIPE_COUNT; pipe++) begin : g_no_way
    assign agu_sq_way_wb_o[pipe] = '0;
  end

  assign agu_sb_drain_way_wb_o = '{
          known: way_known_wb[DRAIN_PIPE],
          way: wb_stage[DRAIN_PIPE].way
      };

  // Regroup the line marks by pipe
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_mark
    for (genvar stage = 0; stage < MARK_STAGE_COUNT; stage++) begin : g_stage
      assign agu_rchk_line_valid_o[pipe][stage] = stage_line_valid[stage][pipe];
      assign agu_rchk_line_o[pipe][stage] = stage_line[stage][pipe];
      assign stage_line_mark[stage][pipe] = rchk_agu_line_mark_i[pipe][stage];
    end
  end

endmodule
