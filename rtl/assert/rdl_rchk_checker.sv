// Store check assertions

module rdl_rchk_checker
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = LQ_DEPTH,
    parameter int unsigned BYTE_WIDTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic [STAGE_COUNT-1:0] sq_rchk_stage_valid_i,
    input rchk_store_t [STAGE_COUNT-1:0] sq_rchk_stage_i,
    input logic [STAGE_COUNT-1:0] sq_rchk_check_valid_i,
    input rchk_load_t [LQ_ENTRIES-1:0] lq_rchk_load_i,
    input logic [LQ_ENTRIES-1:0][DW_BYTES-1:0][BYTE_WIDTH-1:0] lq_rchk_load_lanes_i,
    input ppn_t [SIDE_TABLE_DEPTH-1:0] lq_rchk_side_ppn_i,
    input byte_mask_t [LQ_ENTRIES-1:0] rchk_lq_set_o,
    input byte_mask_t [LQ_ENTRIES-1:0] rchk_lq_clear_o,
    input rchk_setter_t [LQ_ENTRIES-1:0] rchk_lq_setter_o,
    input logic [STAGE_COUNT-1:0] rchk_mdp_store_set_o,
    input mdp_index_t [STAGE_COUNT-1:0] rchk_mdp_store_index_o,
    input rchk_line_event_t dc_rchk_line_event_i,
    input logic [LQ_ENTRIES-1:0] rchk_lq_mark_o,
    input logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_valid_i,
    input line_addr_t [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_i,
    input logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] rchk_agu_line_mark_o,
    input byte_mask_t [LQ_ENTRIES-1:0] lq_rchk_exception_i,
    input logic [LQ_ENTRIES-1:0] lq_rchk_marked_i,
    input logic [LQ_ENTRIES-1:0] lq_rchk_oldest_i,
    input logic [LQ_ENTRIES-1:0] rchk_lq_replay_o,

    // Internal state
    input logic [STAGE_COUNT-1:0] stage_valid_q,
    input rchk_store_t [STAGE_COUNT-1:0] stage_q,
    input logic [STAGE_COUNT-1:0][DW_BYTES-1:0][BYTE_WIDTH-1:0] stage_lanes_q
);

  default clocking @(posedge clk_i);
  endclocking

  // verilator lint_off SYNCASYNCNET
  // Assertions are disabled during reset, which the design uses asynchronously
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Staging and check order
  a_stage_in_order :
  assert property (sq_rchk_stage_valid_i[1] |-> sq_rchk_stage_valid_i[0]);
  // Both parts of a split store share a pointer and name different doublewords
  a_stage_younger :
  assert property (sq_rchk_stage_valid_i[1] |-> sq_ptr_older(
      sq_rchk_stage_i[0].sq_ptr, sq_rchk_stage_i[1].sq_ptr
  ) || ((sq_rchk_stage_i[0].sq_ptr == sq_rchk_stage_i[1].sq_ptr) &&
        (sq_rchk_stage_i[0].dw_addr != sq_rchk_stage_i[1].dw_addr)));
  a_check_in_order :
  assert property (sq_rchk_check_valid_i[1] |-> sq_rchk_check_valid_i[0]);
  a_check_staged :
  assert property ((sq_rchk_check_valid_i & ~stage_valid_q) == '0);

  // Doublewords of both parts of a split load
  // A part performed alone lies in its side table page, next to the other part's doubleword.
  function automatic dw_addr_t first_dw(rchk_load_t load);
    if (load.part.valid && !load.part.second) begin
      return {lq_rchk_side_ppn_i[load.side], load.dw_addr[DW_PAGE_WIDTH-1:0] - DW_PAGE_WIDTH'(1)};
    end
    return load.dw_addr;
  endfunction

  function automatic dw_addr_t second_dw(rchk_load_t load);
    if (load.part.valid) begin
      return load.part.second ?
          {lq_rchk_side_ppn_i[load.side], load.dw_addr[DW_PAGE_WIDTH-1:0] + DW_PAGE_WIDTH'(1)} :
          load.dw_addr;
    end
    return load.page_cross ? {lq_rchk_side_ppn_i[load.side], DW_PAGE_WIDTH'(0)} :
        load.dw_addr + dw_addr_t'(1);
  endfunction

  // Line of a part, which the side table part marks whatever its mask
  function automatic logic part_in_line(rchk_load_t load, logic second, line_addr_t line);
    logic side_part;
    byte_mask_t mask;
    dw_addr_t dw;
    side_part = load.part.valid && (load.part.second == second);
    mask = second ? load.second_mask : load.byte_mask;
    dw = second ? second_dw(load) : first_dw(load);
    if (!load.part.valid && !second) begin
      side_part = 1'b1;
    end
    return (side_part || (mask != '0)) && ((dw >> DW_LINE_LSB) == DW_ADDR_WIDTH'(line));
  endfunction

  // Store writes this load byte, in either part
  function automatic logic writes_byte(logic checked, rchk_store_t store, rchk_load_t load,
                                       int unsigned lane);
    return checked && load.performed && sq_ptr_older(store.sq_ptr, load.sq_boundary) &&
        store.byte_mask[lane] &&
        (((store.dw_addr == first_dw(load)) && load.byte_mask[lane]) ||
         ((store.dw_addr == second_dw(load)) && load.second_mask[lane]));
  endfunction

  // Expected result from the youngest checked store that writes each byte
  byte_mask_t [LQ_ENTRIES-1:0] expect_set;
  byte_mask_t [LQ_ENTRIES-1:0] expect_clear;
  logic [LQ_ENTRIES-1:0][STAGE_COUNT-1:0] expect_store_set;
  logic [LQ_ENTRIES-1:0] expect_untouched;
  logic [LQ_ENTRIES-1:0] expect_mark;

  always_comb begin
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      expect_set[e] = '0;
      expect_clear[e] = '0;
      expect_store_set[e] = '0;
      expect_untouched[e] = !lq_rchk_load_i[e].performed;
      for (int b = 0; b < DW_BYTES; b++) begin
        if (writes_byte(sq_rchk_check_valid_i[1], stage_q[1], lq_rchk_load_i[e], b)) begin
          expect_set[e][b] = stage_lanes_q[1][b] != lq_rchk_load_lanes_i[e][b];
          expect_clear[e][b] = !expect_set[e][b];
          expect_store_set[e][1] = expect_store_set[e][1] || expect_set[e][b];
        end else if (writes_byte(
                sq_rchk_check_valid_i[0], stage_q[0], lq_rchk_load_i[e], b
            )) begin
          expect_set[e][b] = stage_lanes_q[0][b] != lq_rchk_load_lanes_i[e][b];
          expect_clear[e][b] = !expect_set[e][b];
          expect_store_set[e][0] = expect_store_set[e][0] || expect_set[e][b];
        end
      end
      if (lq_rchk_load_i[e].performed) begin
        expect_untouched[e] = 1'b1;
        for (int s = 0; s < STAGE_COUNT; s++) begin
          if (sq_rchk_check_valid_i[s] && sq_ptr_older(
                  stage_q[s].sq_ptr, lq_rchk_load_i[e].sq_boundary
              )) begin
            expect_untouched[e] = 1'b0;
          end
        end
      end
      expect_mark[e] = dc_rchk_line_event_i.valid && lq_rchk_load_i[e].performed &&
          (part_in_line(lq_rchk_load_i[e], 1'b0, dc_rchk_line_event_i.line_addr) ||
           part_in_line(lq_rchk_load_i[e], 1'b1, dc_rchk_line_event_i.line_addr));
    end
  end

  // Check result per load entry
  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_entry
    a_set :
    assert property (rchk_lq_set_o[e] == expect_set[e]);
    a_clear :
    assert property (rchk_lq_clear_o[e] == expect_clear[e]);
    a_setter_valid :
    assert property (rchk_lq_setter_o[e].valid == (expect_store_set[e] != '0));
    a_setter_younger :
    assert property (expect_store_set[e][1] |->
        rchk_lq_setter_o[e].mdp_index == stage_q[1].mdp_index);
    a_setter_older :
    assert property (expect_store_set[e][0] && !expect_store_set[e][1] |->
        rchk_lq_setter_o[e].mdp_index == stage_q[0].mdp_index);
    a_untouched :
    assert property (expect_untouched[e] |->
        (rchk_lq_set_o[e] == '0) && (rchk_lq_clear_o[e] == '0) && !rchk_lq_setter_o[e].valid);
    a_mark :
    assert property (rchk_lq_mark_o[e] == expect_mark[e]);
    a_replay :
    assert property (rchk_lq_replay_o[e] ==
        ((lq_rchk_exception_i[e] != '0) || (lq_rchk_marked_i[e] && !lq_rchk_oldest_i[e])));
  end

  // Loads older than both checked stores, and loads between them
  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_order
    logic load_before;
    logic load_between;
    byte_mask_t older_set;
    byte_mask_t older_clear;

    always_comb begin
      load_before = sq_rchk_check_valid_i[0] &&
          !sq_ptr_older(stage_q[0].sq_ptr, lq_rchk_load_i[e].sq_boundary) &&
          (!sq_rchk_check_valid_i[1] ||
           !sq_ptr_older(stage_q[1].sq_ptr, lq_rchk_load_i[e].sq_boundary));
      load_between = sq_rchk_check_valid_i[1] &&
          sq_ptr_older(stage_q[0].sq_ptr, lq_rchk_load_i[e].sq_boundary) &&
          !sq_ptr_older(stage_q[1].sq_ptr, lq_rchk_load_i[e].sq_boundary);
      for (int b = 0; b < DW_BYTES; b++) begin
        older_set[b] = writes_byte(1'b1, stage_q[0], lq_rchk_load_i[e], b) &&
            (stage_lanes_q[0][b] != lq_rchk_load_lanes_i[e][b]);
        older_clear[b] = writes_byte(1'b1, stage_q[0], lq_rchk_load_i[e], b) &&
            (stage_lanes_q[0][b] == lq_rchk_load_lanes_i[e][b]);
      end
    end

    a_before_untouched :
    assert property (load_before |->
        (rchk_lq_set_o[e] == '0) && (rchk_lq_clear_o[e] == '0) && !rchk_lq_setter_o[e].valid);
    a_between_older_only :
    assert property (load_between |->
        (rchk_lq_set_o[e] == older_set) && (rchk_lq_clear_o[e] == older_clear) &&
        (rchk_lq_setter_o[e].valid == (older_set != '0)));
    a_between_setter :
    assert property (load_between && (older_set != '0) |->
        rchk_lq_setter_o[e].mdp_index == stage_q[0].mdp_index);
  end

  // Check result per checked store
  for (genvar s = 0; s < STAGE_COUNT; s++) begin : g_store
    logic [LQ_ENTRIES-1:0] entry_set;
    for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_entry_set
      assign entry_set[e] = expect_store_set[e][s];
    end
    a_store_set :
    assert property (rchk_mdp_store_set_o[s] == (entry_set != '0));
    a_store_index :
    assert property (stage_valid_q[s] |-> rchk_mdp_store_index_o[s] == stage_q[s].mdp_index);
  end

  // Pipe stage marks
  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_pipe
    for (genvar t = 0; t < MARK_STAGE_COUNT; t++) begin : g_pipe_stage
      a_pipe_mark :
      assert property (rchk_agu_line_mark_o[p][t] ==
          (dc_rchk_line_event_i.valid && agu_rchk_line_valid_i[p][t] &&
           (agu_rchk_line_i[p][t] == dc_rchk_line_event_i.line_addr)));
    end
  end

endmodule

bind rdl_rchk rdl_rchk_checker #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .BYTE_WIDTH(BYTE_WIDTH)
) u_rdl_rchk_checker (.*);
