// Retire check types

package rdl_rchk_pkg;
  import rdl_pkg::*;

  // Staged stores and pipe stages that can be marked
  localparam int unsigned STAGE_COUNT = RETIRE_WIDTH;
  localparam int unsigned MARK_STAGE_COUNT = 3;

  typedef enum logic [1:0] {
    MARK_TAG  = 2'd0,
    MARK_DATA = 2'd1,
    MARK_WB   = 2'd2
  } mark_stage_e;

  // Line address bits inside a doubleword address
  localparam int unsigned DW_LINE_LSB = LINE_OFFSET_WIDTH - DW_OFFSET_WIDTH;

  typedef logic [DW_ADDR_WIDTH-1:0] dw_addr_t;

  // Store fields that do not depend on the lane width
  typedef struct packed {
    sq_ptr_t sq_ptr;
    dw_addr_t dw_addr;
    byte_mask_t byte_mask;
    mdp_index_t mdp_index;
  } rchk_store_t;

  // Load fields that do not depend on the lane width
  typedef struct packed {
    logic performed;
    sq_ptr_t sq_boundary;
    dw_addr_t dw_addr;
    byte_mask_t byte_mask;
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
