// MSHR types

package rdl_mshr_pkg;
  import rdl_pkg::*;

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
