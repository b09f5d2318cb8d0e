// Retire check of one load entry

module rdl_rchk_entry
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
#(
    parameter int unsigned BYTE_WIDTH = 8
) (
    // Checked stores, oldest first
    input logic [STAGE_COUNT-1:0] check_fire_i,
    input rchk_store_t [STAGE_COUNT-1:0] store_i,
    input logic [STAGE_COUNT-1:0][DW_BYTES-1:0][BYTE_WIDTH-1:0] store_lanes_i,
    input dw_addr_t [STAGE_COUNT-1:0] store_dw_before_i,
    input logic [STAGE_COUNT-1:0][SIDE_TABLE_DEPTH-1:0] store_side_hit_i,
    input logic [STAGE_COUNT-1:0][SIDE_TABLE_DEPTH-1:0] store_side_page_i,
    input logic [STAGE_COUNT-1:0][DW_PAGE_WIDTH-1:0] store_dw_after_i,

    // Load entry
    input rchk_load_t load_i,
    input logic [DW_BYTES-1:0][BYTE_WIDTH-1:0] load_lanes_i,

    // Result
    output byte_mask_t set_o,
    output byte_mask_t clear_o,
    output rchk_setter_t setter_o,
    output logic [STAGE_COUNT-1:0] store_set_o
);

  logic [STAGE_COUNT-1:0] store_older;
  logic [STAGE_COUNT-1:0] store_dw_hit;
  logic [STAGE_COUNT-1:0] store_side_first;
  logic [STAGE_COUNT-1:0] store_side_second;
  logic [STAGE_COUNT-1:0] store_hit;
  logic [STAGE_COUNT-1:0] store_second_hit;
  byte_mask_t [STAGE_COUNT-1:0] store_touch;
  byte_mask_t [STAGE_COUNT-1:0] store_differ;
  byte_mask_t [STAGE_COUNT-1:0] store_decides;

  // Match age, doubleword and bytes
  // The second part of a split load lies in the doubleword after the first, so it is matched
  // against the store's doubleword less one, or across a page against the side table. A part
  // performed alone is matched by its page number in the side table and by its page offset,
  // one doubleword before or after the other part's.
  always_comb begin
    for (int s = 0; s < STAGE_COUNT; s++) begin
      store_older[s] = check_fire_i[s] && load_i.performed &&
          sq_ptr_older(store_i[s].sq_ptr, load_i.sq_boundary);
      store_dw_hit[s] = store_i[s].dw_addr == load_i.dw_addr;
      store_side_first[s] = store_side_page_i[s][load_i.side] &&
          (store_dw_after_i[s] == load_i.dw_addr[DW_PAGE_WIDTH-1:0]);
      store_side_second[s] = store_side_page_i[s][load_i.side] &&
          (store_dw_before_i[s][DW_PAGE_WIDTH-1:0] == load_i.dw_addr[DW_PAGE_WIDTH-1:0]);
      if (load_i.part.valid) begin
        store_hit[s] = store_older[s] && (load_i.part.second ? store_dw_hit[s] :
            store_side_first[s]);
        store_second_hit[s] = store_older[s] && (load_i.part.second ? store_side_second[s] :
            store_dw_hit[s]);
      end else begin
        store_hit[s] = store_older[s] && store_dw_hit[s];
        store_second_hit[s] = store_older[s] && (load_i.page_cross ?
            store_side_hit_i[s][load_i.side] : (store_dw_before_i[s] == load_i.dw_addr));
      end
      store_touch[s] = store_i[s].byte_mask & ((load_i.byte_mask & {DW_BYTES{store_hit[s]}}) |
          (load_i.second_mask & {DW_BYTES{store_second_hit[s]}}));
      for (int b = 0; b < DW_BYTES; b++) begin
        store_differ[s][b] = store_lanes_i[s][b] != load_lanes_i[b];
      end
    end
  end

  // Give each byte to the youngest store that writes it
  always_comb begin
    byte_mask_t younger_touch;
    younger_touch = '0;
    for (int s = STAGE_COUNT - 1; s >= 0; s--) begin
      store_decides[s] = store_touch[s] & ~younger_touch;
      younger_touch = younger_touch | store_touch[s];
    end
  end

  // Set on a different value, clear on an equal one
  always_comb begin
    set_o   = '0;
    clear_o = '0;
    for (int s = 0; s < STAGE_COUNT; s++) begin
      set_o = set_o | (store_decides[s] & store_differ[s]);
      clear_o = clear_o | (store_decides[s] & ~store_differ[s]);
      store_set_o[s] = |(store_decides[s] & store_differ[s]);
    end
  end

  // Name the youngest store that set a bit
  always_comb begin
    setter_o = '0;
    for (int s = 0; s < STAGE_COUNT; s++) begin
      if (store_set_o[s]) begin
        setter_o.valid = 1'b1;
        setter_o.mdp_index = store_i[s].mdp_index;
      end
    end
  end

endmodule
