// Store queue forwarding search

module rdl_sq_fwd
  import rdl_pkg::*;
  import rdl_sq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input sq_mask_t upper_i,
    input sq_mask_t entry_wrap_i,
    input sq_mask_t data_valid_i,
    input addr_t [SQ_DEPTH-1:0] addr_i,
    input byte_mask_t [SQ_DEPTH-1:0] byte_mask_i,
    input byte_mask_t [SQ_DEPTH-1:0] second_mask_i,
    input sq_mask_t cross_i,
    input cross_table_t cross_table_i,
    input data_t [SQ_DEPTH-1:0] data_i,

    // Lookup in TAG, answer in DATA
    input logic [PIPE_COUNT-1:0] agu_sq_fwd_valid_tag_i,
    input fwd_req_t [PIPE_COUNT-1:0] agu_sq_fwd_tag_i,
    output fwd_resp_t [PIPE_COUNT-1:0] sq_agu_fwd_data_o,
    output sq_mask_t [PIPE_COUNT-1:0] fwd_onehot_o
);

  typedef struct packed {
    logic overlap;
    logic covers;
    logic data_present;
    sq_ptr_t store;
  } fwd_pick_t;

  localparam int unsigned DW_INDEX_WIDTH = PAGE_OFFSET_WIDTH - DW_OFFSET_WIDTH;

  // Match both doublewords of every entry
  // The second doubleword of a split store inside a page is the one after its first, so the
  // lookup is decremented once per pipe instead of incrementing every entry. A page-crossing
  // store matches through its side table entry.
  byte_mask_t [PIPE_COUNT-1:0][SQ_DEPTH-1:0] entry_lanes;

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      logic [PPN_WIDTH-1:0] load_page;
      logic [DW_INDEX_WIDTH-1:0] load_dw;
      logic [DW_INDEX_WIDTH-1:0] load_dw_before;
      logic [CROSS_ENTRIES-1:0] cross_hit;
      load_page = agu_sq_fwd_tag_i[p].paddr[PADDR_WIDTH-1:PAGE_OFFSET_WIDTH];
      load_dw = agu_sq_fwd_tag_i[p].paddr[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH];
      load_dw_before = load_dw - 1'b1;
      for (int k = 0; k < CROSS_ENTRIES; k++) begin
        cross_hit[k] = cross_table_i[k].valid && (cross_table_i[k].ppn == load_page) &&
            (load_dw == '0);
      end
      for (int i = 0; i < SQ_DEPTH; i++) begin
        logic same_page;
        logic first_hit;
        logic second_hit;
        same_page = addr_i[i][PADDR_WIDTH-1:PAGE_OFFSET_WIDTH] == load_page;
        first_hit = same_page && (addr_i[i][PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH] == load_dw);
        second_hit = same_page && (load_dw != '0) &&
            (addr_i[i][PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH] == load_dw_before);
        for (int k = 0; k < CROSS_ENTRIES; k++) begin
          if (cross_i[i] && cross_hit[k] && (cross_table_i[k].owner == sq_index_t'(i))) begin
            second_hit = 1'b1;
          end
        end
        entry_lanes[p][i] = (byte_mask_i[i] & {DW_BYTES{first_hit}}) |
            (second_mask_i[i] & {DW_BYTES{second_hit}});
      end
    end
  end

  // Find the youngest older overlapping store
  fwd_pick_t [PIPE_COUNT-1:0] fwd_pick;
  fwd_pick_t [PIPE_COUNT-1:0] fwd_pick_q;
  sq_mask_t  [PIPE_COUNT-1:0] fwd_match;
  sq_mask_t  [PIPE_COUNT-1:0] fwd_onehot;

  // An entry exactly one lap behind the boundary counts as older, because a full queue can
  // hold the head there when the boundary equals the tail.
  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int i = 0; i < SQ_DEPTH; i++) begin
        fwd_match[p][i] =
            ((entry_wrap_i[i] == agu_sq_fwd_tag_i[p].sq_boundary.wrap) ?
             (sq_index_t'(i) < agu_sq_fwd_tag_i[p].sq_boundary.index) :
             (sq_index_t'(i) >= agu_sq_fwd_tag_i[p].sq_boundary.index))
            && ((entry_lanes[p][i] & agu_sq_fwd_tag_i[p].byte_mask) != '0);
      end
      fwd_onehot[p] = pick_youngest(fwd_match[p], upper_i);
      fwd_pick[p].overlap = agu_sq_fwd_valid_tag_i[p] && (fwd_match[p] != '0);
      fwd_pick[p].covers = 1'b1;
      fwd_pick[p].data_present = |(data_valid_i & fwd_onehot[p]);
      fwd_pick[p].store = '{
          wrap: |(entry_wrap_i & fwd_onehot[p]),
          index: onehot_index(fwd_onehot[p])
      };
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (fwd_onehot[p][i] && ((agu_sq_fwd_tag_i[p].byte_mask & ~entry_lanes[p][i]) != '0))
        begin
          fwd_pick[p].covers = 1'b0;
        end
      end
    end
  end

  assign fwd_onehot_o = fwd_onehot;

  // Hold the pick for DATA
  for (genvar p = 0; p < PIPE_COUNT; p++) begin : g_fwd
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fwd_pick_q[p] <= '0;
      end else if (agu_sq_fwd_valid_tag_i[p] || fwd_pick_q[p].overlap) begin
        fwd_pick_q[p] <= fwd_pick[p];
      end
    end
  end

  // Answer in DATA from the held pick
  // The picked entry keeps its address and data through DATA even if it leaves at the end of
  // TAG, because a reused entry is written no earlier than the cycle after its allocation.
  sq_mask_t [PIPE_COUNT-1:0] fwd_select;
  data_t [PIPE_COUNT-1:0] fwd_data;
  logic [PIPE_COUNT-1:0][DW_OFFSET_WIDTH-1:0] fwd_offset;

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      fwd_select[p] = index_onehot(fwd_pick_q[p].store.index);
      fwd_data[p]   = '0;
      fwd_offset[p] = '0;
      for (int i = 0; i < SQ_DEPTH; i++) begin
        fwd_data[p] |= data_i[i] & {$bits(data_t) {fwd_select[p][i]}};
        fwd_offset[p] |= addr_i[i][DW_OFFSET_WIDTH-1:0] & {DW_OFFSET_WIDTH{fwd_select[p][i]}};
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PIPE_COUNT; p++) begin
      sq_agu_fwd_data_o[p].overlap = fwd_pick_q[p].overlap;
      sq_agu_fwd_data_o[p].hit =
          fwd_pick_q[p].overlap & fwd_pick_q[p].covers & fwd_pick_q[p].data_present;
      sq_agu_fwd_data_o[p].lanes = rotate_lanes(fwd_data[p], fwd_offset[p]);
      sq_agu_fwd_data_o[p].wait_on = '{kind: WAIT_NONE, id: '0};
      if (fwd_pick_q[p].overlap && !fwd_pick_q[p].covers) begin
        sq_agu_fwd_data_o[p].wait_on = '{
            kind: WAIT_SQ_LEAVE,
            id: WAIT_ID_WIDTH'(fwd_pick_q[p].store)
        };
      end else if (fwd_pick_q[p].overlap && !fwd_pick_q[p].data_present) begin
        sq_agu_fwd_data_o[p].wait_on = '{
            kind: WAIT_STORE_DATA,
            id: WAIT_ID_WIDTH'(fwd_pick_q[p].store)
        };
      end
    end
  end

endmodule
