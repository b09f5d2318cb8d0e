// Retire check types

package rdl_rchk_pkg;
  import rdl_pkg::*;

  // Staged stores and pipe stages that can be marked
  localparam int unsigned STAGE_COUNT = RETIRE_WIDTH;
  localparam int unsigned MARK_STAGE_COUNT = 4;

  // The WB stage offers a second line for the second part of a split load
  typedef enum logic [1:0] {
    MARK_TAG       = 2'd0,
    MARK_DATA      = 2'd1,
    MARK_WB        = 2'd2,
    MARK_WB_SECOND = 2'd3
  } mark_stage_e;

  // Page-crossing side table of the load queue
  localparam int unsigned SIDE_INDEX_WIDTH = $clog2(SIDE_TABLE_DEPTH);
  typedef logic [SIDE_INDEX_WIDTH-1:0] side_index_t;
  typedef logic [PPN_WIDTH-1:0] ppn_t;

  // Line address bits inside a doubleword address, and address bits inside a page
  localparam int unsigned DW_LINE_LSB = LINE_OFFSET_WIDTH - DW_OFFSET_WIDTH;
  localparam int unsigned LINE_PAGE_WIDTH = PAGE_OFFSET_WIDTH - LINE_OFFSET_WIDTH;
  localparam int unsigned DW_PAGE_WIDTH = PAGE_OFFSET_WIDTH - DW_OFFSET_WIDTH;

  typedef logic [DW_ADDR_WIDTH-1:0] dw_addr_t;

  // Store fields that do not depend on the lane width
  typedef struct packed {
    sq_ptr_t sq_ptr;
    dw_addr_t dw_addr;
    byte_mask_t byte_mask;
    mdp_index_t mdp_index;
  } rchk_store_t;

  // Load fields that do not depend on the lane width
  // A split load has its first part in dw_addr and byte_mask and its second part in second_mask,
  // in the next doubleword or, across a page, in doubleword 0 of the side table page. When one
  // part performed alone (part), the side table entry holds that part's page number, and
  // dw_addr names the other part's doubleword, whose page offset places both parts.
  typedef struct packed {
    logic performed;
    sq_ptr_t sq_boundary;
    dw_addr_t dw_addr;
    byte_mask_t byte_mask;
    byte_mask_t second_mask;
    logic page_cross;
    side_index_t side;
    lq_part_t part;
  } rchk_load_t;

  typedef struct packed {
    logic valid;
    mdp_index_t mdp_index;
  } rchk_setter_t;

  typedef struct packed {
    logic valid;
    line_addr_t line_addr;
  } rchk_line_event_t;

  // Predictor fields of a store leaving the SQ, with its check result
  typedef struct packed {
    mdp_index_t mdp_index;
    entry_color_t dispatch_color;
    logic set_bits;
  } sq_leave_train_t;

endpackage
