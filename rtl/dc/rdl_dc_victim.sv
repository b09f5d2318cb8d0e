// Victim way choice

module rdl_dc_victim
  import rdl_pkg::*;
(
    input mesi_e [ WAY_COUNT-1:0] set_state_i,
    input logic  [PLRU_WIDTH-1:0] plru_i,
    input logic  [ WAY_COUNT-1:0] exclude_i,

    output logic victim_valid_o,
    output way_index_t victim_way_o,
    output mesi_e victim_state_o
);

  localparam int unsigned HALF_WAYS = WAY_COUNT / 2;
  localparam int unsigned QUARTER_WAYS = WAY_COUNT / 4;
  localparam int unsigned MIDDLE_NODE_BASE = 1;
  localparam int unsigned LEAF_NODE_BASE = 3;
  localparam int unsigned NODE_INDEX_WIDTH = $clog2(PLRU_WIDTH);

  logic [WAY_COUNT-1:0] allowed;
  logic [WAY_COUNT-1:0] allowed_invalid;
  logic invalid_found;
  way_index_t invalid_way;
  way_index_t tree_way;
  logic [HALF_WAYS-1:0] half_allowed;
  logic [QUARTER_WAYS-1:0] quarter_allowed;
  logic [NODE_INDEX_WIDTH-1:0] middle_node;
  logic [NODE_INDEX_WIDTH-1:0] leaf_node;

  // The tree below is written for eight ways
  if (WAY_COUNT != 8) begin : g_way_count_check
    $fatal(1, "rdl_dc_victim: written for 8 ways, got %0d", WAY_COUNT);
  end

  assign allowed = ~exclude_i;

  // Lowest allowed invalid way
  always_comb begin
    for (int way = 0; way < WAY_COUNT; way++) begin
      allowed_invalid[way] = allowed[way] && (set_state_i[way] == MESI_I);
    end
    invalid_found = |allowed_invalid;
    invalid_way   = '0;
    for (int way = WAY_COUNT - 1; way >= 0; way--) begin
      if (allowed_invalid[way]) begin
        invalid_way = way[WAY_INDEX_WIDTH-1:0];
      end
    end
  end

  // Walk the PLRU tree, turning away from a side with no allowed way.
  // A node bit of 1 points at the upper half of its subtree.
  always_comb begin
    tree_way[2] = plru_i[0] ? (|allowed[WAY_COUNT-1:HALF_WAYS]) : ~(|allowed[HALF_WAYS-1:0]);
    half_allowed = tree_way[2] ? allowed[WAY_COUNT-1:HALF_WAYS] : allowed[HALF_WAYS-1:0];

    middle_node = NODE_INDEX_WIDTH'(MIDDLE_NODE_BASE) + NODE_INDEX_WIDTH'(tree_way[2]);
    tree_way[1] = plru_i[middle_node] ? (|half_allowed[HALF_WAYS-1:QUARTER_WAYS]) :
        ~(|half_allowed[QUARTER_WAYS-1:0]);
    quarter_allowed = tree_way[1] ? half_allowed[HALF_WAYS-1:QUARTER_WAYS] :
        half_allowed[QUARTER_WAYS-1:0];

    leaf_node = NODE_INDEX_WIDTH'(LEAF_NODE_BASE) + NODE_INDEX_WIDTH'(tree_way[2:1]);
    tree_way[0] = plru_i[leaf_node] ? quarter_allowed[1] : ~quarter_allowed[0];
  end

  assign victim_valid_o = |allowed;
  assign victim_way_o   = invalid_found ? invalid_way : tree_way;
  assign victim_state_o = set_state_i[victim_way_o];

endmodule
