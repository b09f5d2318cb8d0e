// Tag copy for one pipe

module rdl_dc_tag_copy
  import rdl_pkg::*;
(
    input logic clk_i,

    // Pipe read of a whole set
    input logic pipe_read_valid_ag_i,
    input set_index_t pipe_read_set_ag_i,

    // Own access to one way, takes the port
    input logic own_valid_i,
    input logic own_write_i,
    input set_index_t own_set_i,
    input way_index_t own_way_i,
    input cache_tag_t own_tag_i,

    output cache_tag_t [WAY_COUNT-1:0] tags_tag_o
);

  for (genvar way = 0; way < WAY_COUNT; way++) begin : g_way
    logic enable;
    set_index_t set;

    // Select the owner of the port
    assign enable = own_valid_i ? (own_way_i == way[WAY_INDEX_WIDTH-1:0]) : pipe_read_valid_ag_i;
    assign set = own_valid_i ? own_set_i : pipe_read_set_ag_i;

    rdl_sram_1p #(
        .DEPTH(SET_COUNT),
        .WIDTH(TAG_WIDTH)
    ) u_sram (
        .clk_i(clk_i),
        .enable_i(enable),
        .write_i(own_valid_i && own_write_i),
        .addr_i(set),
        .wdata_i(own_tag_i),
        .rdata_o(tags_tag_o[way])
    );
  end

endmodule
