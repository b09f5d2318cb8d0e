// Store queue retire and commit

module rdl_sq_commit
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;
  import rdl_sq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queue pointers and entry state
    input sq_ptr_t head_i,
    input sq_ptr_t check_ptr_i,
    input sq_mask_t data_valid_i,
    input sq_mask_t store_op_i,
    input sq_mask_t atomic_op_i,
    input sq_mask_t empty_op_i,
    input sq_mask_t set_bits_i,
    input addr_t [SQ_DEPTH-1:0] addr_i,
    input byte_mask_t [SQ_DEPTH-1:0] byte_mask_i,
    input byte_mask_t [SQ_DEPTH-1:0] second_mask_i,
    input sq_mask_t cross_i,
    input cross_table_t cross_table_i,
    input data_t [SQ_DEPTH-1:0] data_i,
    input mdp_index_t [1:0] head_mdp_index_i,
    input entry_color_t [SQ_DEPTH-1:0] color_i,
    input store_way_t head_way_i,

    // Retire
    input logic [RETIRE_WIDTH-1:0] top_sq_retire_valid_i,
    output sq_ptr_t retire_ptr_o,
    output logic [SQ_INDEX_WIDTH:0] retire_count_o,

    // Commit to the store buffer
    output logic sq_sb_commit_valid_o,
    output sb_commit_t sq_sb_commit_o,
    input logic sb_sq_commit_ready_i,
    output logic commit_fire_o,

    // Predictor fields of the store leaving for the store buffer
    output logic sq_top_leave_valid_o,
    output sq_leave_train_t sq_top_leave_train_o,

    // Operand of a committed atomic or SFENCE.VMA
    input logic [SQ_INDEX_WIDTH-1:0] top_sq_commit_index_i,
    output data_t sq_top_commit_data_o
);

  sq_ptr_t retire_ptr_q;

  // Present the committed head
  sq_mask_t head_select;
  logic head_committed;
  logic head_data_valid;
  data_t head_data;
  addr_t head_addr;
  byte_mask_t head_byte_mask;
  byte_mask_t head_second_mask;
  logic head_cross;
  logic head_split;
  logic commit_second_q;
  logic commit_transfer;

  logic head_checked;
  logic head_store;
  sq_leave_train_t head_train;

  assign head_select = index_onehot(head_i.index);
  assign head_committed = (head_i != retire_ptr_q);

  always_comb begin
    // LR has no data, and the store buffer drops the commit of every entry that is not a store
    head_data_valid = |((data_valid_i | empty_op_i) & head_select);
    head_store = |(store_op_i & head_select);
    head_data = '0;
    head_addr = '0;
    head_byte_mask = '0;
    head_second_mask = '0;
    head_train = '0;
    head_train.mdp_index = head_mdp_index_i[head_i.index[0]];
    for (int i = 0; i < SQ_DEPTH; i++) begin
      head_data |= data_i[i] & {$bits(data_t) {head_select[i]}};
      head_addr |= addr_i[i] & {$bits(addr_t) {head_select[i]}};
      head_byte_mask |= byte_mask_i[i] & {$bits(byte_mask_t) {head_select[i]}};
      head_second_mask |= second_mask_i[i] & {$bits(byte_mask_t) {head_select[i]}};
      head_train.dispatch_color |= color_i[i] & {$bits(entry_color_t) {head_select[i]}};
      head_train.set_bits |= set_bits_i[i] & head_select[i];
    end
  end

  // Move only checked stores, and atomics, which are checked when they perform
  assign head_checked = sq_ptr_older(head_i, check_ptr_i) || (|(atomic_op_i & head_select));
  assign sq_sb_commit_valid_o = head_committed & head_data_valid & head_checked;
  assign commit_transfer = sq_sb_commit_valid_o & sb_sq_commit_ready_i;

  // Send a split store as two transfers, first part first, and free the entry after the second
  // A line-crossing store then takes two store buffer entries in order.
  assign head_cross = |(cross_i & head_select);
  assign head_split = head_second_mask != '0;
  assign commit_fire_o = commit_transfer && (!head_split || commit_second_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_second_q <= 1'b0;
    end else if (commit_transfer) begin
      commit_second_q <= head_split && !commit_second_q;
    end
  end

  // Train the predictor on the store that leaves
  assign sq_top_leave_valid_o = commit_fire_o & head_store;
  assign sq_top_leave_train_o = head_train;

  always_comb begin
    sq_sb_commit_o.dw_addr = head_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH];
    sq_sb_commit_o.byte_mask = head_byte_mask;
    sq_sb_commit_o.lanes = rotate_lanes(head_data, head_addr[DW_OFFSET_WIDTH-1:0]);
    sq_sb_commit_o.way = head_way_i;
    if (commit_second_q) begin
      sq_sb_commit_o.dw_addr = second_dw(
          head_addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH], head_cross, cross_ppn_of(cross_table_i, head_i.index)
      );
      sq_sb_commit_o.byte_mask = head_second_mask;
    end
  end

  // Count retired stores
  logic [SQ_INDEX_WIDTH:0] retire_count;

  always_comb begin
    retire_count = '0;
    for (int slot = 0; slot < RETIRE_WIDTH; slot++) begin
      retire_count = retire_count + (SQ_INDEX_WIDTH + 1)'(top_sq_retire_valid_i[slot]);
    end
  end

  assign retire_count_o = retire_count;
  assign retire_ptr_o   = retire_ptr_q;

  // Advance the retire pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_ptr_q <= '0;
    end else if (retire_count != '0) begin
      retire_ptr_q <= sq_ptr_add(retire_ptr_q, retire_count);
    end
  end

  // Read the committed operand for the store buffer
  always_comb begin
    sq_top_commit_data_o = '0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (top_sq_commit_index_i == SQ_INDEX_WIDTH'(i)) begin
        sq_top_commit_data_o |= data_i[i];
      end
    end
  end

endmodule
