// Store queue issue and unknown-address picks

module rdl_sq_pick
  import rdl_pkg::*;
  import rdl_sq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry order and next-cycle state
    input sq_mask_t upper_i,
    input sq_mask_t entry_wrap_i,
    input sq_mask_t unknown_next_i,
    input sq_mask_t parked_stay_i,

    // Parks and grant in AG
    input logic [ADDR_PIPE_COUNT-1:0] park_live_i,
    input sq_ptr_t [ADDR_PIPE_COUNT-1:0] park_ptr_i,
    input logic issue_grant_i,

    // Allocation, and an atomic waiting for its check
    input logic [DISPATCH_WIDTH-1:0] alloc_store_i,
    input sq_ptr_t [DISPATCH_WIDTH-1:0] alloc_ptr_i,
    input logic atomic_wait_next_i,
    input sq_ptr_t stage_ptr_next_i,

    // Replay candidate
    output logic issue_valid_o,
    output sq_ptr_t issue_ptr_o,
    output sq_mask_t issue_pick_o,
    output logic issue_fire_o,

    // Oldest unknown address
    output sq_mask_t unknown_pick_o,
    output logic oldest_unknown_valid_o,
    output sq_ptr_t oldest_unknown_o
);

  // Present the oldest parked address from a register
  // The pick is made a cycle ahead over the next cycle's parked entries, because a pick from the
  // head pointer and the entry states reaches the tag RAM address too late.
  logic issue_valid_q;
  sq_ptr_t issue_ptr_q;
  sq_mask_t issue_pick;
  logic issue_fire;

  assign issue_pick = index_onehot(issue_ptr_q.index) & {SQ_DEPTH{issue_valid_q}};
  assign issue_fire = issue_valid_q & issue_grant_i;
  assign issue_valid_o = issue_valid_q;
  assign issue_ptr_o = issue_ptr_q;
  assign issue_pick_o = issue_pick;
  assign issue_fire_o = issue_fire;

  // Register the oldest unknown address of the next cycle
  // The pick orders the entries that stay from the head, not from the next head. Only a committed
  // head can leave, and its address is known, so the order and the wrap bits agree, and the
  // commit handshake stays off this path. Parks and grants keep an address unknown, so the late
  // AG decisions are not needed either. Allocated entries are younger than every entry that stays.
  sq_mask_t unknown_pick;
  logic oldest_unknown_valid_q;
  sq_ptr_t oldest_unknown_q;

  assign unknown_pick = pick_oldest(unknown_next_i, upper_i);
  assign unknown_pick_o = unknown_pick;

  // An SC or AMO that has left for the store buffer stays the oldest unknown until its check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_unknown_valid_q <= 1'b0;
      oldest_unknown_q <= '0;
    end else if (atomic_wait_next_i) begin
      oldest_unknown_valid_q <= 1'b1;
      oldest_unknown_q <= stage_ptr_next_i;
    end else if (unknown_next_i != '0) begin
      oldest_unknown_valid_q <= 1'b1;
      oldest_unknown_q <= '{
          wrap: |(entry_wrap_i & unknown_pick),
          index: onehot_index(unknown_pick)
      };
    end else begin
      oldest_unknown_valid_q <= alloc_store_i != '0;
      oldest_unknown_q <= alloc_store_i[0] ? alloc_ptr_i[0] : alloc_ptr_i[1];
    end
  end

  assign oldest_unknown_valid_o = oldest_unknown_valid_q;
  assign oldest_unknown_o = oldest_unknown_q;

  // Pick the next issue candidate without the late AG decisions first
  // Parked entries that stay parked give two picks, one for a grant of the current candidate and
  // one without. The grant chooses between them, and a fresh operand parked in this cycle wins
  // when it is older.
  sq_mask_t stay_pick;
  sq_mask_t stay_pick_granted;
  sq_ptr_t stay_ptr;
  sq_ptr_t stay_ptr_granted;
  logic issue_valid_d;
  sq_ptr_t issue_ptr_d;

  assign stay_pick = pick_oldest(parked_stay_i, upper_i);
  assign stay_pick_granted = pick_oldest(parked_stay_i & ~issue_pick, upper_i);
  assign stay_ptr = '{wrap: |(entry_wrap_i & stay_pick), index: onehot_index(stay_pick)};
  assign stay_ptr_granted = '{
          wrap: |(entry_wrap_i & stay_pick_granted),
          index: onehot_index(stay_pick_granted)
      };

  always_comb begin
    issue_valid_d = issue_fire ? (stay_pick_granted != '0) : (stay_pick != '0);
    issue_ptr_d   = issue_fire ? stay_ptr_granted : stay_ptr;
    for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin
      if (park_live_i[p] && (!issue_valid_d || sq_ptr_older(park_ptr_i[p], issue_ptr_d))) begin
        issue_valid_d = 1'b1;
        issue_ptr_d   = park_ptr_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_ptr_q   <= '0;
    end else begin
      issue_valid_q <= issue_valid_d;
      issue_ptr_q   <= issue_ptr_d;
    end
  end

endmodule
