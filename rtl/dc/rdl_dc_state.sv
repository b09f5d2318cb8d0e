// Data cache line state and PLRU

module rdl_dc_state
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // One state write a cycle
    input logic state_write_valid_i,
    input set_index_t state_write_set_i,
    input way_index_t state_write_way_i,
    input mesi_e state_write_value_i,

    // Ways read by the pipes, registered at the end of TAG
    input logic [PIPE_COUNT-1:0] plru_touch_i,
    input set_index_t [PIPE_COUNT-1:0] plru_set_i,
    input way_index_t [PIPE_COUNT-1:0] plru_way_i,

    // Contents
    output mesi_e [ WAY_COUNT-1:0] state_o[SET_COUNT],
    output logic  [PLRU_WIDTH-1:0] plru_o [SET_COUNT]
);

  localparam int unsigned MIDDLE_NODE_BASE = 1;
  localparam int unsigned LEAF_NODE_BASE = 3;
  localparam int unsigned NODE_INDEX_WIDTH = $clog2(PLRU_WIDTH);

  typedef logic [PLRU_WIDTH-1:0] plru_t;
  typedef mesi_e [WAY_COUNT-1:0] set_state_t;

  // Make a way the most recently used. A node bit of 1 points the next
  // victim at the upper half of its subtree.
  function automatic plru_t plru_touch(plru_t plru, way_index_t way);
    plru_t touched;
    logic [NODE_INDEX_WIDTH-1:0] middle_node;
    logic [NODE_INDEX_WIDTH-1:0] leaf_node;
    middle_node = NODE_INDEX_WIDTH'(MIDDLE_NODE_BASE) + NODE_INDEX_WIDTH'(way[2]);
    leaf_node = NODE_INDEX_WIDTH'(LEAF_NODE_BASE) + NODE_INDEX_WIDTH'(way[2:1]);
    touched = plru;
    touched[0] = ~way[2];
    touched[middle_node] = ~way[1];
    touched[leaf_node] = ~way[0];
    return touched;
  endfunction

  set_state_t state_q[SET_COUNT];
  plru_t plru_q[SET_COUNT];

  // State and PLRU flops
  for (genvar set = 0; set < SET_COUNT; set++) begin : g_set
    for (genvar way = 0; way < WAY_COUNT; way++) begin : g_way
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[set][way] <= MESI_I;
        end else if (state_write_valid_i && (state_write_set_i == set[SET_INDEX_WIDTH-1:0]) &&
                     (state_write_way_i == way[WAY_INDEX_WIDTH-1:0])) begin
          state_q[set][way] <= state_write_value_i;
        end
      end
    end

    logic [PIPE_COUNT-1:0] set_touch;
    plru_t set_plru_next;

    // Apply the touches to this set in pipe order, so a later pipe's path wins on a shared node
    always_comb begin
      set_plru_next = plru_q[set];
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        set_touch[pipe] = plru_touch_i[pipe] && (plru_set_i[pipe] == set[SET_INDEX_WIDTH-1:0]);
        if (set_touch[pipe]) begin
          set_plru_next = plru_touch(set_plru_next, plru_way_i[pipe]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        plru_q[set] <= '0;
      end else if (|set_touch) begin
        plru_q[set] <= set_plru_next;
      end
    end
  end

  assign state_o = state_q;
  assign plru_o  = plru_q;

endmodule
