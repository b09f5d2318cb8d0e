// Store queue check staging

module rdl_sq_stage
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
  import rdl_sq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue pointers and entry state
    input sq_ptr_t head_i,
    input sq_ptr_t alloc_base_i,
    input logic commit_fire_i,
    input sq_mask_t store_op_i,
    input sq_mask_t empty_op_i,
    input sq_mask_t known_i,
    input sq_mask_t data_valid_i,
    input sq_mask_t data_hit_i,
    input data_t write_data_i,
    input mem_size_e [SQ_DEPTH-1:0] size_i,
    input mdp_index_t [1:0] stage_mdp_index_i,
    input addr_t [SQ_DEPTH-1:0] addr_i,
    input data_t [SQ_DEPTH-1:0] data_i,
    input entry_color_t [SQ_DEPTH-1:0] color_i,
    input cross_table_t cross_table_i,

    // Flush
    input logic top_sq_flush_valid_i,
    input sq_ptr_t top_sq_flush_index_i,

    // Pointers
    output sq_ptr_t stage_ptr_o,
    output sq_ptr_t stage_ptr_next_o,
    output sq_ptr_t check_ptr_o,
    output logic stage_behind_head_o,
    output logic atomic_wait_next_o,

    // Next cycle's two oldest unchecked stores, and the staged ones checked in this cycle
    output logic [RETIRE_WIDTH-1:0] sq_rchk_stage_valid_o,
    output rchk_store_t [RETIRE_WIDTH-1:0] sq_rchk_stage_o,
    output data_t [RETIRE_WIDTH-1:0] sq_rchk_stage_lanes_o,
    output logic [RETIRE_WIDTH-1:0] sq_rchk_check_valid_o,
    input logic [RETIRE_WIDTH-1:0] rchk_sq_store_set_i,
    output entry_color_t [RETIRE_WIDTH-1:0] sq_top_check_color_o,
    output sq_mask_t set_bits_o,

    // Atomic performed at the store buffer head
    input logic sb_sq_atomic_check_valid_i,
    input atomic_check_t sb_sq_atomic_check_i,
    output logic sq_sb_atomic_check_ready_o
);

  sq_ptr_t stage_ptr_q;
  sq_ptr_t stage_ptr_d;
  sq_ptr_t check_ptr_q;
  sq_mask_t set_bits_q;

  // Stage the two oldest unchecked stores
  // A store is staged once its address is in the entry, so its check comes two cycles after the
  // address was written back. A load that passed TAG a cycle before that write has recorded its
  // bytes by then, and the pipes make a load that overlaps a store written back in its TAG cycle
  // retry. Only data written in this cycle has to be merged. The stage pointer waits behind an SC
  // or AMO that has left for the store buffer, until the buffer presents it performed. LR and
  // SFENCE.VMA write nothing and are staged with no bytes.
  logic [RETIRE_WIDTH-1:0] check_valid_q;
  logic [RETIRE_WIDTH-1:0] stage_ready;
  logic [RETIRE_WIDTH-1:0] check_valid_d;
  logic [SQ_INDEX_WIDTH:0] check_count;
  logic stage_behind_head;
  logic atomic_fire;
  logic stage_flushed;
  logic [RETIRE_WIDTH-1:0] stage_split;
  rchk_store_t [RETIRE_WIDTH-1:0] slot_store;
  data_t [RETIRE_WIDTH-1:0] slot_lanes;
  logic [DW_ADDR_WIDTH-1:0] first_second_dw;
  byte_mask_t first_second_mask;
  logic check_pair_q;
  logic check_pair_d;

  // The stage pointer is at most a store buffer's depth behind the head and at most a full queue
  // ahead of it, so a full lap ahead must not read as behind, as it would in sq_ptr_older.
  assign stage_behind_head = (stage_ptr_q.wrap == head_i.wrap) ?
      (stage_ptr_q.index < head_i.index) : (stage_ptr_q.index > head_i.index);

  // Measure from the head, because a store queue flushed whole while every entry is staged puts
  // the stage pointer a full lap from the flush pointer
  logic [SQ_INDEX_WIDTH+1:0] stage_distance;

  assign stage_distance = {1'b0, sq_ptr_distance(head_i, stage_ptr_q)};
  assign sq_sb_atomic_check_ready_o = stage_behind_head;
  assign atomic_fire = sb_sq_atomic_check_valid_i & stage_behind_head;

  for (genvar slot = 0; slot < RETIRE_WIDTH; slot++) begin : g_stage
    sq_ptr_t stage_ptr;
    sq_mask_t stage_select;
    logic stage_live;
    logic stage_store;
    logic stage_empty;
    logic stage_known;
    logic stage_data_valid;
    logic [1:0] stage_size;
    mdp_index_t stage_mdp_index;
    addr_t stage_addr;
    data_t stage_data;

    assign stage_ptr = sq_ptr_add(stage_ptr_q, (SQ_INDEX_WIDTH + 1)'(slot));
    assign stage_mdp_index = stage_mdp_index_i[stage_ptr.index[0]];
    assign stage_select = index_onehot(stage_ptr.index);
    assign stage_live = !stage_behind_head &&
        ((stage_distance + (SQ_INDEX_WIDTH + 2)'(slot)) <
         {1'b0, sq_ptr_distance(
        head_i, alloc_base_i
    )});

    // Read the entry with this cycle's data applied
    always_comb begin
      stage_size = '0;
      stage_addr = '0;
      stage_data = '0;
      for (int i = 0; i < SQ_DEPTH; i++) begin
        stage_size |= size_i[i] & {2{stage_select[i]}};
        stage_addr |= addr_i[i] & {$bits(addr_t) {stage_select[i]}};
        stage_data |= (data_hit_i[i] ? write_data_i : data_i[i]) & {$bits(
            data_t
        ) {stage_select[i]}};
      end
      stage_store = |(store_op_i & stage_select);
      stage_empty = |(empty_op_i & stage_select);
      stage_known = |(known_i & stage_select);
      stage_data_valid = |((data_valid_i | data_hit_i) & stage_select);
      stage_ready[slot] = stage_live &&
          (stage_empty || (stage_store && stage_known && stage_data_valid));
      stage_split[slot] = stage_store &&
          crosses_dw(mem_size_e'(stage_size), stage_addr[DW_OFFSET_WIDTH-1:0]);
    end

    // Find the second part of a split store in slot 0
    if (slot == 0) begin : g_second
      assign first_second_dw = second_dw(
          stage_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH],
          &stage_addr[PAGE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH],
          cross_ppn_of(cross_table_i, stage_ptr.index)
      );
      assign first_second_mask = second_lanes(
          mem_size_e'(stage_size), stage_addr[DW_OFFSET_WIDTH-1:0]
      );
    end

    // Take the atomic in slot 0 when the buffer presents it
    always_comb begin
      slot_store[slot] = '{
          sq_ptr: stage_ptr,
          dw_addr: stage_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH],
          byte_mask:
          stage_store
          ?
          size_byte_mask(mem_size_e'(stage_size), stage_addr[DW_OFFSET_WIDTH-1:0])
          : '0,
          mdp_index: stage_mdp_index
      };
      slot_lanes[slot] = rotate_lanes(stage_data, stage_addr[DW_OFFSET_WIDTH-1:0]);
      if ((slot == 0) && atomic_fire) begin
        slot_store[slot] = '{
            sq_ptr: sb_sq_atomic_check_i.sq_index,
            dw_addr: sb_sq_atomic_check_i.dw_addr,
            byte_mask: sb_sq_atomic_check_i.byte_mask,
            mdp_index: sb_sq_atomic_check_i.mdp_index
        };
        slot_lanes[slot] = sb_sq_atomic_check_i.lanes;
      end
    end
  end

  // Stage both parts of a split store in slot 0 as a pair with one pointer
  // The parts name different doublewords, so the pair rule of the check never meets both.
  always_comb begin
    sq_rchk_stage_o = slot_store;
    sq_rchk_stage_lanes_o = slot_lanes;
    check_pair_d = stage_ready[0] && stage_split[0] && !atomic_fire;
    if (check_pair_d) begin
      sq_rchk_stage_o[1] = '{
          sq_ptr: slot_store[0].sq_ptr,
          dw_addr: first_second_dw,
          byte_mask: first_second_mask,
          mdp_index: slot_store[0].mdp_index
      };
      sq_rchk_stage_lanes_o[1] = slot_lanes[0];
    end
  end

  // Check slot 1 only together with slot 0
  always_comb begin
    check_valid_d[0] = stage_ready[0] || atomic_fire;
    check_valid_d[1] = check_pair_d || (stage_ready[0] && stage_ready[1] && !stage_split[1]);
    check_count = (SQ_INDEX_WIDTH + 1)'(check_valid_d[0]) +
        (SQ_INDEX_WIDTH + 1)'(check_valid_d[1] && !check_pair_d);
  end

  assign sq_rchk_stage_valid_o = check_valid_d;
  assign sq_rchk_check_valid_o = check_valid_q;

  // Advance the stage and check pointers, pulling both back to a flush that passes them
  // Stores dropped after their check need no undo, because every load they checked is younger.
  // Distances from the head tell a flush of the whole queue from a flush at a full tail.
  assign stage_flushed = top_sq_flush_valid_i && !stage_behind_head && (sq_ptr_distance(
      head_i, top_sq_flush_index_i
  ) < sq_ptr_distance(
      head_i, stage_ptr_q
  ));
  assign stage_ptr_d = stage_flushed ? top_sq_flush_index_i : sq_ptr_add(stage_ptr_q, check_count);

  // Find whether the stage pointer waits behind the head in the next cycle
  sq_ptr_t head_d;

  assign head_d = sq_ptr_add(head_i, (SQ_INDEX_WIDTH + 1)'(commit_fire_i));
  assign atomic_wait_next_o = (stage_ptr_d.wrap == head_d.wrap) ?
      (stage_ptr_d.index < head_d.index) : (stage_ptr_d.index > head_d.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_ptr_q   <= '0;
      check_ptr_q   <= '0;
      check_valid_q <= '0;
      check_pair_q <= 1'b0;
    end else begin
      check_pair_q <= check_pair_d;
      stage_ptr_q   <= stage_ptr_d;
      check_ptr_q   <= stage_flushed ? top_sq_flush_index_i : stage_ptr_q;
      check_valid_q <= check_valid_d;
    end
  end

  assign stage_ptr_o = stage_ptr_q;
  assign stage_ptr_next_o = stage_ptr_d;
  assign check_ptr_o = check_ptr_q;
  assign stage_behind_head_o = stage_behind_head;

  // Read the dispatch colors of the stores checked in this cycle
  sq_mask_t [RETIRE_WIDTH-1:0] check_select;

  always_comb begin
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      check_select[slot] = index_onehot(
          sq_ptr_add(check_ptr_q, (SQ_INDEX_WIDTH + 1)'((slot == 1) && !check_pair_q)).index);
      sq_top_check_color_o[slot] = '0;
      for (int i = 0; i < SQ_DEPTH; i++) begin
        sq_top_check_color_o[slot] |= color_i[i] & {$bits(entry_color_t) {check_select[slot][i]}};
      end
    end
  end

  // Keep whether each checked store set a bit, for the predictor when it leaves
  sq_mask_t set_bits_write;

  always_comb begin
    set_bits_write = '0;
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      set_bits_write |= check_select[slot] & {SQ_DEPTH{check_valid_q[slot]}};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (set_bits_write[i]) begin
        set_bits_q[i] <= (check_select[0][i] && check_valid_q[0] && rchk_sq_store_set_i[0]) ||
            (check_select[1][i] && check_valid_q[1] && rchk_sq_store_set_i[1]);
      end
    end
  end

  assign set_bits_o = set_bits_q;

endmodule
