// MSHR types

package rdl_mshr_pkg;
  import rdl_pkg::*;

  typedef enum logic [2:0] {
    MSHR_IDLE    = 3'd0,
    MSHR_VICTIM  = 3'd1,
    MSHR_GET     = 3'd2,
    MSHR_GRANT   = 3'd3,
    MSHR_UPGRADE = 3'd4,
    MSHR_WRITE   = 3'd5,
    MSHR_SETTLE  = 3'd6
  } mshr_phase_e;

  typedef struct packed {
    cache_tag_t tag;
    set_index_t set;
  } line_parts_t;

  typedef struct packed {
    line_parts_t line_addr;
    logic want_m;
    logic holds_shared;
  } mshr_entry_t;

  typedef enum logic [1:0] {
    VICTIM_FREE = 2'd0,
    VICTIM_READ = 2'd1,
    VICTIM_PUT  = 2'd2,
    VICTIM_ACK  = 2'd3
  } victim_phase_e;

  typedef struct packed {
    set_index_t set;
    cache_tag_t tag;
    line_data_t data;
  } victim_entry_t;

  typedef logic [VICTIM_ID_WIDTH-1:0] victim_id_t;

endpackage
