// Address pipe DATA stage

module rdl_agu_data
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
  import rdl_agu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Operations from TAG
    input logic [PIPE_COUNT-1:0] tag_load_live_i,
    input logic [PIPE_COUNT-1:0] tag_store_live_i,
    input logic tag_drain_valid_i,
    input data_stage_t [PIPE_COUNT-1:0] tag_next_i,

    // Flush
    input logic   top_agu_flush_valid_i,
    input flush_t top_agu_flush_i,

    // Answers
    input logic [PIPE_COUNT-1:0] tlb_agu_pmp_fault_data_i,
    input data_t [PIPE_COUNT-1:0] dc_agu_read_data_i,
    input fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_i,
    input fwd_resp_t [PIPE_COUNT-1:0] sb_agu_fwd_data_i,

    // Misses
    output logic [PIPE_COUNT-1:0] agu_mshr_req_valid_data_o,
    output mshr_req_t [PIPE_COUNT-1:0] agu_mshr_req_data_o,
    input mshr_resp_t [PIPE_COUNT-1:0] mshr_agu_resp_data_i,

    // Line marks
    output logic [PIPE_COUNT-1:0] line_valid_o,
    output line_addr_t [PIPE_COUNT-1:0] line_o,
    input logic [PIPE_COUNT-1:0] line_mark_i,

    // Page-crossing side table room in the store queue
    input logic [1:0] sq_agu_cross_free_i,
    input sq_ptr_t sq_agu_retire_ptr_i,

    // Page-crossing side table room in the load queue
    input logic [SIDE_INDEX_WIDTH:0] lq_agu_cross_free_i,
    input logic lq_agu_oldest_load_valid_i,
    input lq_ptr_t lq_agu_oldest_load_i,

    // First part of a split access in WB
    input logic [PIPE_COUNT-1:0] wb_load_valid_i,
    input logic [PIPE_COUNT-1:0] wb_store_valid_i,
    input wb_stage_t [PIPE_COUNT-1:0] wb_stage_i,
    input logic [PIPE_COUNT-1:0] wb_line_mark_i,

    // Split load part that replays alone, and the lanes of its performed part
    output lq_ptr_t [PIPE_COUNT-1:0] agu_lq_part_index_data_o,
    input logic [PIPE_COUNT-1:0] lq_agu_part_data_i,
    input data_t [PIPE_COUNT-1:0] lq_agu_part_lanes_data_i,

    // Operations entering WB
    output logic [PIPE_COUNT-1:0] data_load_live_o,
    output logic [PIPE_COUNT-1:0] data_store_live_o,
    output logic data_drain_valid_o,
    output logic [PIPE_COUNT-1:0] data_port_valid_o,
    output wb_stage_t [PIPE_COUNT-1:0] data_next_o
);

  logic [PIPE_COUNT-1:0] data_load_valid_q;
  logic [ADDR_PIPE_COUNT-1:0] data_store_valid_q;
  logic [PIPE_COUNT-1:0] data_store_valid;
  logic data_drain_valid_q;
  data_stage_t [PIPE_COUNT-1:0] data_q;

  // TAG to DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_load_valid_q  <= '0;
      data_store_valid_q <= '0;
      data_drain_valid_q <= 1'b0;
    end else begin
      data_load_valid_q  <= tag_load_live_i;
      data_store_valid_q <= tag_store_live_i[ADDR_PIPE_COUNT-1:0];
      data_drain_valid_q <= tag_drain_valid_i;
    end
  end

  assign data_store_valid = PIPE_COUNT'(data_store_valid_q);

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_data_payload
    always_ff @(posedge clk_i) begin
      if (tag_load_live_i[pipe] || tag_store_live_i[pipe] || ((pipe == DRAIN_PIPE) && tag_drain_valid_i)) begin
        data_q[pipe] <= tag_next_i[pipe];
      end
    end
  end

  // DATA stage

  logic [PIPE_COUNT-1:0] data_load_live;
  logic [PIPE_COUNT-1:0] data_store_live;
  logic [PIPE_COUNT-1:0] data_drain;
  logic [PIPE_COUNT-1:0] data_port_valid;
  wb_stage_t [PIPE_COUNT-1:0] data_next;
  logic [PIPE_COUNT-1:0] data_lone;
  logic [PIPE_COUNT-1:0] part_done;

  localparam wait_t RETRY = '{kind: WAIT_RETRY, id: '0};
  localparam wait_t SIDE_TABLE = '{kind: WAIT_SIDE_TABLE, id: '0};

  // Let a page-crossing store finish only when the side table can take it
  // The last free entry goes only to the oldest unretired store, so that one always gets an
  // entry. Pipe 0 is served first when both pipes finish one.
  logic [PIPE_COUNT-1:0] cross_store;
  logic [PIPE_COUNT-1:0] cross_room;

  always_comb begin
    logic [1:0] free;
    free = sq_agu_cross_free_i;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      cross_room[pipe] = (free >= 2'd2) ||
          ((free == 2'd1) && (sq_ptr_t'(data_q[pipe].index) == sq_agu_retire_ptr_i));
      if (cross_store[pipe] && cross_room[pipe]) begin
        free = free - 2'd1;
      end
    end
  end

  // Let a page-crossing load finish by the same rule on the load queue's table, where the last
  // entry goes to the oldest load-class entry
  logic [PIPE_COUNT-1:0] cross_load;
  logic [PIPE_COUNT-1:0] cross_load_room;

  always_comb begin
    logic [SIDE_INDEX_WIDTH:0] free;
    free = lq_agu_cross_free_i;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      cross_load_room[pipe] = (free >= (SIDE_INDEX_WIDTH + 1)'(2)) || ((free != '0) &&
          lq_agu_oldest_load_valid_i && (lq_ptr_t'(data_q[pipe].index) == lq_agu_oldest_load_i));
      if (cross_load[pipe] && cross_load_room[pipe]) begin
        free = free - (SIDE_INDEX_WIDTH + 1)'(1);
      end
    end
  end

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_data
    data_stage_t stage;
    paddr_t paddr;
    logic exception;
    exc_cause_e cause;
    logic done;
    logic miss;
    wait_t wait_on;
    data_t value;
    fwd_resp_t sq_answer;
    logic late_race;
    logic first_part;
    logic second_part;
    logic first_present;
    // The first part lends its outcome, address and lanes only
    // verilator lint_off UNUSEDSIGNAL
    wb_stage_t first;
    // verilator lint_on UNUSEDSIGNAL
    data_t first_lanes;
    logic [DW_OFFSET_WIDTH-1:0] align_offset;
    wb_stage_t part_next;
    wb_stage_t merged;
    data_t result_vaddr;
    logic carry_vaddr;

    assign stage = data_q[pipe];
    assign paddr = {stage.ppn, stage.vaddr[PAGE_OFFSET_WIDTH-1:0]};

    // Drop operations the flush removes
    assign data_load_live[pipe] = data_load_valid_q[pipe] && !(top_agu_flush_valid_i && lq_younger(
        stage.index, top_agu_flush_i.lq_index
    ));
    assign data_store_live[pipe] = data_store_valid[pipe]
        && !(top_agu_flush_valid_i && sq_younger(
        stage.index, top_agu_flush_i.sq_index
    ));
    assign data_drain[pipe] = (pipe == DRAIN_PIPE) && data_drain_valid_q;

    // Retry a load that met a store address in flight
    // The first part of a split load is recorded a cycle later than a load that passed TAG with
    // it, so it also retries on a store in WB now, which could otherwise be checked before the
    // load is recorded. The store's age is not compared here, because DATA has no SQ boundary.
    always_comb begin
      late_race = 1'b0;
      for (int other = 0; other < PIPE_COUNT; other++) begin
        if (wb_store_valid_i[other] && store_meets_load(
                wb_stage_i[other], paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH], stage.mask
            )) begin
          late_race = 1'b1;
        end
      end
      late_race = late_race && first_part && stage.follow && !stage.ordered;
    end

    always_comb begin
      sq_answer = sq_agu_fwd_data_i[pipe];
      if (stage.store_race || late_race) begin
        sq_answer.overlap = 1'b1;
        sq_answer.hit = 1'b0;
        sq_answer.wait_on = '{kind: WAIT_RETRY, id: '0};
      end
    end

    rdl_agu_outcome u_outcome (
        .drain_i(data_drain[pipe]),
        .store_i(data_store_valid[pipe] || stage.address_only || stage.atomic),
        .store_class_i(stage.store_class),
        .exception_i(stage.exception),
        .cause_i(stage.cause),
        .walk_wait_i(stage.walk_wait),
        .offset_i(align_offset),
        .lane_mask_i(stage.mask),
        .other_lanes_i(data_lone[pipe] ? (lq_agu_part_lanes_data_i[pipe] & ~expand_mask(
            stage.mask
        )) : (second_part ? first_lanes : '0)),
        .size_i(stage.size),
        .is_unsigned_i(stage.is_unsigned),
        .hit_i(stage.lookup.hit),
        .state_i(stage.lookup.state),
        .bank_grant_i(stage.bank_grant),
        .pmp_fault_i(tlb_agu_pmp_fault_data_i[pipe]),
        .bank_data_i(dc_agu_read_data_i[pipe]),
        .sq_answer_i(sq_answer),
        .sb_answer_i(sb_agu_fwd_data_i[pipe]),
        .mshr_answer_i(mshr_agu_resp_data_i[pipe]),
        .exception_o(exception),
        .cause_o(cause),
        .done_o(done),
        .miss_o(miss),
        .wait_on_o(wait_on),
        .value_o(value)
    );

    // Request an MSHR on a miss
    assign agu_mshr_req_valid_data_o[pipe] = miss && (data_load_live[pipe] || data_drain[pipe]);
    assign agu_mshr_req_data_o[pipe] = '{
            line_addr: paddr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH],
            want_m: data_drain[pipe],
            holds_shared: data_drain[pipe] && stage.lookup.hit && (stage.lookup.state == MESI_S),
            shared_way: stage.lookup.way
        };

    // Find the first part of a split access, one cycle ahead in WB
    assign first_part = stage.split.valid && !stage.split.part;
    assign second_part = stage.split.valid && stage.split.part;

    // A load whose entry holds a performed part is the other part, replayed alone
    assign agu_lq_part_index_data_o[pipe] = lq_ptr_t'(stage.index);
    assign data_lone[pipe] = data_load_valid_q[pipe] && lq_agu_part_data_i[pipe];
    assign first = wb_stage_i[pipe];
    assign first_present = (data_store_valid[pipe] ? wb_store_valid_i[pipe] :
                                                       wb_load_valid_i[pipe])
        && first.hold && (first.index == stage.index);
    assign first_lanes = rotate_left_bytes(
        first.data, first.paddr[DW_OFFSET_WIDTH-1:0]
    ) & expand_mask(
        first.mask
    );
    assign align_offset = stage.split.valid ? stage.split.offset : paddr[DW_OFFSET_WIDTH-1:0];

    // Find the VA that a waiting access is replayed from
    // A walk leaves no PA, and a split access keeps its VA because its parts may lie in two pages.
    // A second part that replays alone keeps its own VA with the offset of the access, and so
    // does a held first part that did not perform, for the entry to replay it from.
    assign result_vaddr = (!second_part || merged.part == WB_FIRST_DONE || data_lone[pipe]) ?
        {stage.vaddr[XLEN-1:DW_OFFSET_WIDTH], align_offset} : first_part_vaddr(
        stage.vaddr[XLEN-1:DW_OFFSET_WIDTH], stage.split.offset
    );
    assign carry_vaddr = stage.address_only || (!merged.done && !merged.exception &&
        (merged.hold || ((stage.walk_wait || stage.split.valid) && merged.part != WB_SECOND_DONE)));

    assign part_next = '{
            index: stage.index,
            rob_tag: stage.rob_tag,
            done: done,
            exception: exception,
            cause: cause,
            wait_on: wait_on,
            paddr: paddr,
            translated: 1'b1,
            second_ppn: stage.ppn,
            mask: stage.mask,
            way: stage.lookup.way,
            data:
            exception
            ?
            {stage.vaddr[XLEN-1:DW_OFFSET_WIDTH], second_part ? '0 : align_offset}
            : (
            data_store_valid[pipe] ? '0 : value
            ),
            marked: stage.marked || line_mark_i[pipe],
            issue_color: stage.issue_color,
            ordered: stage.ordered,
            atomic: stage.atomic,
            hold: first_part && stage.follow,
            part: data_lone[pipe] ? WB_LONE : WB_WHOLE
        };

    // Merge the parts of a split access
    // A first part whose second part did not follow ends as a retry, because its bytes alone
    // do not make the value. The second part reports the first fault, or the first wait.
    always_comb begin
      merged = part_next;
      if (first_part && !stage.follow && !exception && done) begin
        merged.done = 1'b0;
        merged.wait_on = RETRY;
      end
      if (second_part && !first_present && !data_lone[pipe]) begin
        if (!exception) begin
          merged.done = 1'b0;
          merged.wait_on = RETRY;
        end
      end else if (second_part && !data_lone[pipe]) begin
        merged.paddr = first.paddr;
        merged.mask = first.mask | stage.mask;
        merged.marked = part_next.marked || first.marked || wb_line_mark_i[pipe];
        merged.ordered = first.ordered && stage.ordered;
        if (first.exception) begin
          merged.exception = 1'b1;
          merged.cause = first.cause;
          merged.data = first.data;
          merged.done = 1'b0;
          merged.wait_on = '0;
        end else if (part_done[pipe] && cross_load_room[pipe]) begin
          merged.done = 1'b0;
          merged.wait_on = first.done ? wait_on : first.wait_on;
          merged.part = first.done ? WB_FIRST_DONE : WB_SECOND_DONE;
        end else if (!exception && !first.done) begin
          // Retry at once when the second part retries, so that it can perform alone while
          // the first part still waits
          merged.done = 1'b0;
          merged.wait_on = (!done && (wait_on.kind == WAIT_RETRY)) ? wait_on : first.wait_on;
        end else if ((cross_store[pipe] && !cross_room[pipe]) ||
                     (cross_load[pipe] && !cross_load_room[pipe] && !part_done[pipe])) begin
          merged.done = 1'b0;
          merged.wait_on = SIDE_TABLE;
        end
      end
    end

    // Find a page-crossing access about to finish
    assign cross_store[pipe] = data_store_live[pipe] && second_part && first_present
        && first.done && done && !exception
        && (&first.paddr[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]);
    assign cross_load[pipe] = data_load_live[pipe] && second_part && first_present
        && ((first.done && done && !exception && (&first.paddr[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH]))
        || part_done[pipe]);

    // Let one part of a split load perform while the other waits, when the side table can
    // take the performed part's page number
    assign part_done[pipe] = data_load_live[pipe] && second_part && first_present && !stage.atomic
        && !exception && !first.exception && (first.done != done);

    // Return the VA of an access that must be translated again
    always_comb begin
      data_next[pipe] = merged;
      if (carry_vaddr) begin
        data_next[pipe].translated = 1'b0;
        data_next[pipe].data = result_vaddr;
      end
    end

    // Keep SFENCE.VMA off the writeback port, and an atomic unless it faulted, because both
    // write back after their commit
    assign data_port_valid[pipe] = (data_load_live[pipe] || data_store_live[pipe])
        && (data_next[pipe].done || data_next[pipe].exception) && !data_next[pipe].hold
        && !stage.address_only && !(stage.atomic && !data_next[pipe].exception);
  end

  assign data_load_live_o = data_load_live;
  assign data_store_live_o = data_store_live;
  assign data_drain_valid_o = data_drain_valid_q;
  assign data_port_valid_o = data_port_valid;
  assign data_next_o = data_next;

  // Offer the line of each load for marking
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_mark
    assign line_valid_o[pipe] = data_load_valid_q[pipe];
    assign line_o[pipe] = {
      data_q[pipe].ppn, data_q[pipe].vaddr[PAGE_OFFSET_WIDTH-1:LINE_OFFSET_WIDTH]
    };
  end

endmodule
