// Address pipe WB stage

module rdl_agu_wb
  import rdl_pkg::*;
  import rdl_agu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Operations from DATA
    input logic [PIPE_COUNT-1:0] data_load_live_i,
    input logic [PIPE_COUNT-1:0] data_store_live_i,
    input logic data_drain_valid_i,
    input logic [PIPE_COUNT-1:0] data_port_valid_i,
    input wb_stage_t [PIPE_COUNT-1:0] data_next_i,

    // Results
    output logic [PIPE_COUNT-1:0] agu_lq_result_valid_wb_o,
    output lq_result_t [PIPE_COUNT-1:0] agu_lq_result_wb_o,
    output logic [PIPE_COUNT-1:0] agu_lq_held_valid_wb_o,
    output logic [PIPE_COUNT-1:0] agu_sq_result_valid_wb_o,
    output sq_result_t [PIPE_COUNT-1:0] agu_sq_result_wb_o,
    output logic agu_sb_drain_result_valid_wb_o,
    output sb_drain_result_t agu_sb_drain_result_wb_o,
    input sb_index_t sb_agu_drain_head_i,
    output logic agu_dc_drain_write_valid_wb_o,
    output dc_drain_write_t agu_dc_drain_write_wb_o,

    // Store buffer writeback of atomics and fences
    input logic sb_agu_wb_valid_i,
    input writeback_t sb_agu_wb_i,
    output logic agu_sb_wb_ready_o,

    // Writeback port register
    output logic [PIPE_COUNT-1:0] agu_top_wb_valid_o,
    output writeback_t [PIPE_COUNT-1:0] agu_top_wb_o,

    // Line marks
    output logic [PIPE_COUNT-1:0] line_valid_o,
    output line_addr_t [PIPE_COUNT-1:0] line_o,
    input logic [PIPE_COUNT-1:0] line_mark_i,
    output logic [PIPE_COUNT-1:0] second_line_valid_o,
    output line_addr_t [PIPE_COUNT-1:0] second_line_o,
    input logic [PIPE_COUNT-1:0] second_line_mark_i,

    // Store addresses for the TAG race check
    output logic [PIPE_COUNT-1:0] wb_load_valid_o,
    output logic [PIPE_COUNT-1:0] wb_store_valid_o,
    output wb_stage_t [PIPE_COUNT-1:0] wb_stage_o
);

  logic [PIPE_COUNT-1:0] wb_load_valid_q;
  logic [ADDR_PIPE_COUNT-1:0] wb_store_valid_q;
  logic [PIPE_COUNT-1:0] wb_store_valid;
  logic wb_drain_valid_q;
  logic [PIPE_COUNT-1:0] wb_port_valid_q;
  wb_stage_t [PIPE_COUNT-1:0] wb_q;

  // Take the store buffer writeback on an address pipe with nothing in DATA, pipe 1 first
  // Writeback slot 2 carries the load pipe's loads only.
  logic [PIPE_COUNT-1:0] sb_wb_take;
  wb_stage_t sb_wb_stage;

  always_comb begin
    sb_wb_take = '0;
    for (int pipe = ADDR_PIPE_COUNT - 1; pipe >= 0; pipe--) begin
      if (sb_agu_wb_valid_i && (sb_wb_take == '0) && !data_load_live_i[pipe]
          && !data_store_live_i[pipe] && !((pipe == DRAIN_PIPE) && data_drain_valid_i)) begin
        sb_wb_take[pipe] = 1'b1;
      end
    end
    sb_wb_stage = '0;
    sb_wb_stage.rob_tag = sb_agu_wb_i.rob_tag;
    sb_wb_stage.exception = sb_agu_wb_i.exception;
    sb_wb_stage.cause = sb_agu_wb_i.cause;
    sb_wb_stage.data = sb_agu_wb_i.data;
  end

  assign agu_sb_wb_ready_o = |sb_wb_take;

  // DATA to WB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_load_valid_q  <= '0;
      wb_store_valid_q <= '0;
      wb_drain_valid_q <= 1'b0;
      wb_port_valid_q  <= '0;
    end else begin
      wb_load_valid_q  <= data_load_live_i;
      wb_store_valid_q <= data_store_live_i[ADDR_PIPE_COUNT-1:0];
      wb_drain_valid_q <= data_drain_valid_i;
      wb_port_valid_q  <= data_port_valid_i | sb_wb_take;
    end
  end

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_wb_payload
    always_ff @(posedge clk_i) begin
      if (data_load_live_i[pipe] || data_store_live_i[pipe] || ((pipe == DRAIN_PIPE) && data_drain_valid_i)) begin
        wb_q[pipe] <= data_next_i[pipe];
      end else if (sb_wb_take[pipe]) begin
        wb_q[pipe] <= sb_wb_stage;
      end
    end
  end

  // WB stage

  localparam byte_mask_t FULL_MASK = '1;

  assign wb_store_valid = PIPE_COUNT'(wb_store_valid_q);

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_wb
    data_t lanes;
    byte_mask_t byte_mask;
    addr_t result_addr;

    // Give the queue the PA, or the VA that a waiting access is replayed from
    assign result_addr = wb_q[pipe].translated ? ADDR_WIDTH'(wb_q[pipe].paddr)
                                               : wb_q[pipe].data[ADDR_WIDTH-1:0];

    // Return the load bytes to their lanes
    // The lanes of a split load wrap around the doubleword, while its byte mask keeps the
    // first part only, as the queue derives it from the size and address.
    // A second part performed alone gives the lanes below the offset only
    assign lanes = rotate_left_bytes(
        wb_q[pipe].data, wb_q[pipe].paddr[DW_OFFSET_WIDTH-1:0]
    ) & expand_mask(
        wb_q[pipe].mask & ((wb_q[pipe].part == WB_SECOND_DONE) ?
            ~(FULL_MASK << wb_q[pipe].paddr[DW_OFFSET_WIDTH-1:0]) : FULL_MASK)
    );
    assign byte_mask = wb_q[pipe].mask & (FULL_MASK << wb_q[pipe].paddr[DW_OFFSET_WIDTH-1:0]);

    // Hold back the first part of a split load, which the second part reports
    // The held first part still gives the queue its lanes, or the VA it did not perform from,
    // because the second part's result carries either the lanes or the VA of one part only.
    assign agu_lq_result_valid_wb_o[pipe] = wb_load_valid_q[pipe] && !wb_q[pipe].hold;
    assign agu_lq_held_valid_wb_o[pipe] = wb_load_valid_q[pipe] && wb_q[pipe].hold;
    assign agu_lq_result_wb_o[pipe] = '{
            index: lq_ptr_t'(wb_q[pipe].index),
            performed: wb_q[pipe].done,
            exception: wb_q[pipe].exception,
            wait_on: wb_q[pipe].wait_on,
            addr: result_addr,
            translated: wb_q[pipe].translated,
            byte_mask: byte_mask,
            lanes: lanes,
            second_ppn:
            (
            wb_q[pipe].part == WB_FIRST_DONE
            ) ?
            wb_q[pipe].paddr[PADDR_WIDTH-1:PAGE_OFFSET_WIDTH]
            :
            wb_q[pipe].second_ppn,
            marked: wb_q[pipe].marked || line_mark_i[pipe] || second_line_mark_i[pipe],
            issue_color: wb_q[pipe].issue_color,
            ordered: wb_q[pipe].ordered,
            part: '{
                valid: wb_q[pipe].part inside {WB_FIRST_DONE, WB_SECOND_DONE},
                second: wb_q[pipe].part == WB_SECOND_DONE
            }
        };

    // Give the SQ the results of the address pipes, and tie off the load pipe's port
    if (pipe < ADDR_PIPE_COUNT) begin : g_store_result
      assign agu_sq_result_valid_wb_o[pipe] = wb_store_valid[pipe] && !wb_q[pipe].hold;
      assign agu_sq_result_wb_o[pipe] = '{
              index: sq_ptr_t'(wb_q[pipe].index),
              done: wb_q[pipe].done,
              exception: wb_q[pipe].exception,
              wait_on: wb_q[pipe].wait_on,
              addr: result_addr,
              translated: wb_q[pipe].translated,
              byte_mask: wb_q[pipe].mask,
              second_ppn: wb_q[pipe].second_ppn
          };
    end else begin : g_no_store_result
      assign agu_sq_result_valid_wb_o[pipe] = 1'b0;
      assign agu_sq_result_wb_o[pipe] = '0;
    end

    assign agu_top_wb_valid_o[pipe] = wb_port_valid_q[pipe];
    assign agu_top_wb_o[pipe] = '{
            rob_tag: wb_q[pipe].rob_tag,
            exception: wb_q[pipe].exception,
            cause: wb_q[pipe].cause,
            data: wb_q[pipe].data
        };
  end

  // Offer the line of each load for marking, and the line of the second part of a split load
  // The merged result keeps the first part's PA, so the second line is rebuilt from the next
  // doubleword and the second part's page number. A part that replayed alone has its own PA.
  localparam int unsigned LINE_PAGE_WIDTH = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH;

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_mark
    logic [LINE_PAGE_WIDTH-1:0] second_line_page;

    assign line_valid_o[pipe] = wb_load_valid_q[pipe];
    assign line_o[pipe] = wb_q[pipe].paddr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH];

    assign second_line_page = wb_q[pipe].paddr[PAGE_OFFSET_WIDTH-1:LINE_OFFSET_WIDTH] +
        LINE_PAGE_WIDTH'(&wb_q[pipe].paddr[LINE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]);
    assign second_line_valid_o[pipe] = wb_load_valid_q[pipe] && !wb_q[pipe].hold &&
        (wb_q[pipe].part != WB_LONE) &&
        ((wb_q[pipe].mask & ~(FULL_MASK << wb_q[pipe].paddr[DW_OFFSET_WIDTH-1:0])) != '0);
    assign second_line_o[pipe] = {wb_q[pipe].second_ppn, second_line_page};
  end

  // Report the drain and write its banks
  // Drains write in buffer order. One whose entry is not the head followed a drain that failed,
  // so it is turned into a retry.
  logic drain_in_order;
  logic drain_done;

  assign drain_in_order = sb_index_t'(wb_q[DRAIN_PIPE].index) == sb_agu_drain_head_i;
  assign drain_done = wb_q[DRAIN_PIPE].done && drain_in_order;
  assign agu_sb_drain_result_valid_wb_o = wb_drain_valid_q;
  assign agu_sb_drain_result_wb_o = '{
          index: sb_index_t'(wb_q[DRAIN_PIPE].index),
          done: drain_done,
          wait_on: drain_in_order ? wb_q[DRAIN_PIPE].wait_on : '{kind: WAIT_RETRY, id: '0}
      };
  assign agu_dc_drain_write_valid_wb_o = wb_drain_valid_q && drain_done;
  assign agu_dc_drain_write_wb_o = '{
          set: wb_q[DRAIN_PIPE].paddr[LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH],
          way: wb_q[DRAIN_PIPE].way,
          banks: wb_q[DRAIN_PIPE].mask
      };

  assign wb_load_valid_o = wb_load_valid_q;
  assign wb_store_valid_o = wb_store_valid;
  assign wb_stage_o = wb_q;

endmodule
