// Predictor types

package rdl_mdp_pkg;

  import rdl_pkg::*;

  // Table geometry
  localparam int unsigned MDP_BANK_COUNT = 2;
  localparam int unsigned MDP_ROW_COUNT = 64;
  localparam int unsigned MDP_ROW_WIDTH = 6;
  localparam int unsigned MDP_WORD_WIDTH = 64;
  localparam int unsigned MDP_SLOT_WIDTH = 5;
  localparam int unsigned MDP_WORD_INDEX_WIDTH = MDP_INDEX_WIDTH - MDP_SLOT_WIDTH;
  localparam color_t MDP_COLOR_MAX = 2'd3;

  // Queues, counters and monitor
  localparam int unsigned MDP_DEFER_DEPTH = 4;
  localparam int unsigned MDP_UPDATE_DEPTH = 4;
  localparam int unsigned MDP_COUNT_WIDTH = 16;
  localparam int unsigned MDP_MONITOR_WIDTH = 16;
  localparam int unsigned MDP_IDLE_WIDTH = 2;

  typedef logic [MDP_ROW_WIDTH-1:0] mdp_row_t;
  typedef logic [MDP_SLOT_WIDTH-1:0] mdp_slot_t;
  typedef logic [MDP_WORD_INDEX_WIDTH-1:0] mdp_word_index_t;
  typedef logic [MDP_WORD_WIDTH-1:0] mdp_word_t;
  typedef logic [MDP_COUNT_WIDTH-1:0] mdp_count_t;

  // Dispatch read with the queue entries it fills
  typedef struct packed {
    mdp_index_t mdp_index;
    logic lq_valid;
    lq_ptr_t lq_index;
    logic sq_valid;
    sq_ptr_t sq_index;
  } mdp_read_t;

  // Color result for the queues
  typedef struct packed {
    color_t color;
    logic lq_valid;
    lq_ptr_t lq_index;
    logic sq_valid;
    sq_ptr_t sq_index;
  } mdp_result_t;

  // Retire without replay
  typedef struct packed {
    mdp_index_t mdp_index;
    logic store;
    color_t new_color;
    color_t dispatch_color;
  } mdp_success_t;

  // Replay caused by exception bits
  typedef struct packed {
    mdp_index_t load_index;
    color_t load_issue_color;
    mdp_index_t store_index;
    color_t store_dispatch_color;
  } mdp_collision_t;

  // One masked table write
  typedef struct packed {
    mdp_index_t mdp_index;
    color_t color;
  } mdp_update_t;

  // Index fields
  // These helpers read only some fields of their argument.
  // verilator lint_off UNUSEDSIGNAL
  function automatic mdp_word_index_t index_word(mdp_index_t index);
    return index[MDP_INDEX_WIDTH-1:MDP_SLOT_WIDTH];
  endfunction

  function automatic logic index_bank(mdp_index_t index);
    return index[MDP_SLOT_WIDTH];
  endfunction

  function automatic mdp_row_t index_row(mdp_index_t index);
    return index[MDP_INDEX_WIDTH-1:MDP_SLOT_WIDTH+1];
  endfunction

  function automatic mdp_slot_t index_slot(mdp_index_t index);
    return index[MDP_SLOT_WIDTH-1:0];
  endfunction

  function automatic logic entry_flushed(mdp_read_t entry, flush_t flush);
    return read_flushed(entry.lq_valid, entry.lq_index, entry.sq_valid, entry.sq_index, flush);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Entry at or after the flush point
  function automatic logic read_flushed(logic lq_valid, lq_ptr_t lq_index, logic sq_valid,
                                        sq_ptr_t sq_index, flush_t flush);
    return (lq_valid && !lq_ptr_older(lq_index, flush.lq_index)) ||
        (sq_valid && !sq_ptr_older(sq_index, flush.sq_index));
  endfunction

  function automatic color_t color_increment(color_t color);
    return (color == MDP_COLOR_MAX) ? MDP_COLOR_MAX : color + color_t'(1);
  endfunction

  function automatic color_t color_decrement(color_t color);
    return (color == '0) ? '0 : color - color_t'(1);
  endfunction

endpackage
