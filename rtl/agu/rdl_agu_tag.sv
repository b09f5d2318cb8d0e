// Address pipe TAG stage

module rdl_agu_tag
  import rdl_pkg::*;
  import rdl_agu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Winners from AG
    input logic [PIPE_COUNT-1:0] ag_load_i,
    input logic [ADDR_PIPE_COUNT-1:0] ag_store_i,
    input logic ag_drain_i,
    input tag_stage_t [PIPE_COUNT-1:0] ag_stage_i,
    input logic [PIPE_COUNT-1:0] ag_second_part_i,

    // Flush
    input logic   top_agu_flush_valid_i,
    input flush_t top_agu_flush_i,

    // Translation
    input paddr_t [PIPE_COUNT-1:0] tlb_agu_paddr_tag_i,
    input logic   [PIPE_COUNT-1:0] tlb_agu_fault_tag_i,
    input logic   [PIPE_COUNT-1:0] tlb_agu_miss_tag_i,

    // Cache tags and banks
    output cache_tag_t [PIPE_COUNT-1:0] agu_dc_lookup_tag_tag_o,
    input dc_lookup_t [PIPE_COUNT-1:0] dc_agu_lookup_tag_i,
    output logic [PIPE_COUNT-1:0] agu_dc_bank_req_valid_tag_o,
    output dc_bank_req_t [PIPE_COUNT-1:0] agu_dc_bank_req_tag_o,
    output logic [PIPE_COUNT-1:0][BANK_COUNT-1:0] agu_dc_bank_hint_tag_o,
    input logic [PIPE_COUNT-1:0] dc_agu_bank_grant_tag_i,

    // Forwarding lookups
    output logic [PIPE_COUNT-1:0] agu_fwd_valid_tag_o,
    output fwd_req_t [PIPE_COUNT-1:0] agu_fwd_tag_o,

    // Store addresses in WB
    input logic [PIPE_COUNT-1:0] wb_store_valid_i,
    input wb_stage_t [PIPE_COUNT-1:0] wb_stage_i,

    // Line marks
    output logic [PIPE_COUNT-1:0] line_valid_o,
    output line_addr_t [PIPE_COUNT-1:0] line_o,
    input logic [PIPE_COUNT-1:0] line_mark_i,

    // Operations entering DATA
    output logic [PIPE_COUNT-1:0] tag_load_live_o,
    output logic [PIPE_COUNT-1:0] tag_store_live_o,
    output logic tag_drain_valid_o,
    output data_stage_t [PIPE_COUNT-1:0] tag_next_o
);

  logic [PIPE_COUNT-1:0] tag_load_valid_q;
  logic [ADDR_PIPE_COUNT-1:0] tag_store_valid_q;
  logic [PIPE_COUNT-1:0] tag_store_valid;
  logic tag_drain_valid_q;
  tag_stage_t [PIPE_COUNT-1:0] tag_q;
  logic [PIPE_COUNT-1:0][PIPE_COUNT-1:0] tag_yields;

  // AG to TAG
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_load_valid_q  <= '0;
      tag_store_valid_q <= '0;
      tag_drain_valid_q <= 1'b0;
    end else begin
      tag_load_valid_q  <= ag_load_i;
      tag_store_valid_q <= ag_store_i;
      tag_drain_valid_q <= ag_drain_i;
    end
  end

  // Load the payload every cycle, because an enable from the arbitration and the range check
  // would fan out to every bit at the end of AG
  always_ff @(posedge clk_i) begin
    tag_q <= ag_stage_i;
  end

  assign tag_store_valid = PIPE_COUNT'(tag_store_valid_q);

  // Order the bank requests of each pair of pipes
  // Between two loads the younger yields, so the oldest load is never held back by a younger one
  // in a lower pipe. Otherwise the higher pipe yields. The age compare is made in AG and only its
  // result is registered, so the bank arbiter in TAG sees a flop.
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_yield_self
    assign tag_yields[pipe][pipe] = 1'b0;
  end

  for (genvar high = 1; high < PIPE_COUNT; high++) begin : g_yield_high
    for (genvar low = 0; low < high; low++) begin : g_yield_low
      logic high_older;
      logic high_older_q;

      assign high_older = ag_load_i[high] && ag_load_i[low] && lq_ptr_older(
          lq_ptr_t'(ag_stage_i[high].index), lq_ptr_t'(ag_stage_i[low].index)
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          high_older_q <= 1'b0;
        end else begin
          high_older_q <= high_older;
        end
      end

      assign tag_yields[high][low] = !high_older_q;
      assign tag_yields[low][high] = high_older_q;
    end
  end


  // TAG stage

  logic [PIPE_COUNT-1:0] tag_load_live;
  logic [PIPE_COUNT-1:0] tag_store_live;
  logic [PIPE_COUNT-1:0] tag_drain;
  logic [PIPE_COUNT-1:0] tag_translated;
  logic [PIPE_COUNT-1:0] tag_access;
  paddr_t [PIPE_COUNT-1:0] tag_paddr;
  data_stage_t [PIPE_COUNT-1:0] tag_next;

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_tag
    dc_lookup_t lookup;
    logic owned;
    logic store_race;

    assign lookup = dc_agu_lookup_tag_i[pipe];
    assign owned = lookup.hit && state_owned(lookup.state);

    // Drop operations the flush removes
    assign tag_load_live[pipe] = tag_load_valid_q[pipe] && !(top_agu_flush_valid_i && lq_younger(
        tag_q[pipe].index, top_agu_flush_i.lq_index
    ));
    assign tag_store_live[pipe] = tag_store_valid[pipe] && !(top_agu_flush_valid_i && sq_younger(
        tag_q[pipe].index, top_agu_flush_i.sq_index
    ));
    assign tag_drain[pipe] = (pipe == DRAIN_PIPE) && tag_drain_valid_q;

    // Take the physical address from the TLB or from the drain line
    assign tag_translated[pipe] = (tag_load_valid_q[pipe] || tag_store_valid[pipe])
        && !tag_q[pipe].exception && !tag_q[pipe].address_only;
    assign tag_paddr[pipe] = tag_drain[pipe] ? tag_q[pipe].vaddr[PADDR_WIDTH-1:0]
                                             : tlb_agu_paddr_tag_i[pipe];
    assign agu_dc_lookup_tag_tag_o[pipe] = tag_paddr[pipe][PADDR_WIDTH-1:PAGE_OFFSET_WIDTH];

    // An LR, SC or AMO from the load queue only translates here
    assign tag_access[pipe] = tag_load_live[pipe] && !tag_q[pipe].exception
        && !tag_q[pipe].address_only && !tag_q[pipe].atomic && !tlb_agu_fault_tag_i[pipe]
        && !tlb_agu_miss_tag_i[pipe];

    // Request the bank
    assign agu_dc_bank_req_valid_tag_o[pipe] = (tag_access[pipe] && lookup.hit)
        || (tag_drain[pipe] && owned);
    assign agu_dc_bank_req_tag_o[pipe] = '{
            banks:
            tag_drain[pipe]
            ?
            tag_q[pipe].mask
            :
            BANK_COUNT
            '(
            1
            ) <<
            tag_paddr[pipe][DW_OFFSET_WIDTH+:BANK_INDEX_WIDTH],
            set: tag_paddr[pipe][LINE_OFFSET_WIDTH+:SET_INDEX_WIDTH],
            way: lookup.way,
            drain: tag_drain[pipe],
            yields: tag_yields[pipe]
        };

    // Name every bank the operation in TAG may request, from registers only
    assign agu_dc_bank_hint_tag_o[pipe] = tag_drain[pipe] ? tag_q[pipe].mask :
        (tag_load_valid_q[pipe] ? BANK_COUNT'(1) << tag_q[pipe].vaddr[DW_OFFSET_WIDTH+:BANK_INDEX_WIDTH]
                                : '0);

    // Send the forwarding lookup
    assign agu_fwd_valid_tag_o[pipe] = tag_access[pipe];
    assign agu_fwd_tag_o[pipe] = '{
            sq_boundary: tag_q[pipe].sq_boundary,
            paddr: tag_paddr[pipe],
            byte_mask: tag_q[pipe].mask
        };

    // A store address written back in this cycle is not yet seen by forwarding, and its retire
    // check may run before this load performs, so the load retries instead. The lanes below the
    // offset of a split store belong to its second doubleword.
    always_comb begin
      store_race = 1'b0;
      for (int other = 0; other < PIPE_COUNT; other++) begin
        // verilator lint_off UNUSEDSIGNAL
        // Only the address, mask and outcome of the store are compared
        wb_stage_t store;
        // verilator lint_on UNUSEDSIGNAL
        byte_mask_t first_lanes;
        logic [DW_ADDR_WIDTH-1:0] second_dw;
        store = wb_stage_i[other];
        first_lanes = byte_mask_t'('1) << store.paddr[DW_OFFSET_WIDTH-1:0];
        second_dw = {
          store.second_ppn,
          store.paddr[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH] + 1'b1
        };
        if (wb_store_valid_i[other] && store.done && sq_ptr_older(
                sq_ptr_t'(store.index), tag_q[pipe].sq_boundary
            ) && (((store.paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH] ==
                    tag_paddr[pipe][PADDR_WIDTH-1:DW_OFFSET_WIDTH]) &&
                   ((store.mask & first_lanes & tag_q[pipe].mask) != '0)) ||
                  ((second_dw == tag_paddr[pipe][PADDR_WIDTH-1:DW_OFFSET_WIDTH]) &&
                   ((store.mask & ~first_lanes & tag_q[pipe].mask) != '0)))) begin
          store_race = 1'b1;
        end
      end
    end

    assign tag_next[pipe] = '{
            index: tag_q[pipe].index,
            rob_tag: tag_q[pipe].rob_tag,
            size: tag_q[pipe].size,
            is_unsigned: tag_q[pipe].is_unsigned,
            exception:
            tag_q[pipe].exception
            || (
            tag_translated[pipe] && tlb_agu_fault_tag_i[pipe]
            ),
            cause:
            tag_q[pipe].exception
            ?
            tag_q[pipe].cause
            : (
            tag_q[pipe].store_class ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE
            ),
            walk_wait:
            tag_translated[pipe]
            && !
            tlb_agu_fault_tag_i[pipe]
            &&
            tlb_agu_miss_tag_i[pipe],
            vaddr: tag_q[pipe].vaddr,
            ppn: tag_paddr[pipe][PADDR_WIDTH-1:PAGE_OFFSET_WIDTH],
            mask: tag_q[pipe].mask,
            lookup: lookup,
            bank_grant: agu_dc_bank_req_valid_tag_o[pipe] && dc_agu_bank_grant_tag_i[pipe],
            store_race: store_race,
            marked: line_mark_i[pipe],
            issue_color: tag_q[pipe].issue_color,
            ordered: tag_q[pipe].ordered,
            atomic: tag_q[pipe].atomic,
            split: tag_q[pipe].split,
            follow: ag_second_part_i[pipe],
            store_class: tag_q[pipe].store_class,
            address_only: tag_q[pipe].address_only
        };
  end


  assign tag_load_live_o = tag_load_live;
  assign tag_store_live_o = tag_store_live;
  assign tag_drain_valid_o = tag_drain_valid_q;
  assign tag_next_o = tag_next;

  // Offer the line of each load for marking
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_mark
    assign line_valid_o[pipe] = tag_access[pipe];
    assign line_o[pipe] = tag_paddr[pipe][PADDR_WIDTH-1:LINE_OFFSET_WIDTH];
  end

endmodule
