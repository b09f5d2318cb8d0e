// Store buffer atomic and fence slot

module rdl_sb_atomic
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Committed atomic, FENCE or SFENCE.VMA
    input logic top_sb_barrier_valid_i,
    input sb_barrier_t top_sb_barrier_i,
    output logic busy_o,
    output logic own_entry_o,

    // Older stores
    input logic ring_empty_i,
    input sq_ptr_t sq_sb_head_i,

    // Drain slot and bank write
    output logic atomic_drain_valid_o,
    output line_addr_t atomic_drain_line_o,
    output logic [BANK_COUNT-1:0] atomic_drain_banks_o,
    input logic atomic_drain_done_i,
    input line_data_t dc_sb_drain_line_wb_i,
    output data_t atomic_write_lanes_o,
    output byte_mask_t atomic_write_mask_o,

    // Forwarding hazard of an SC or AMO not yet written
    output logic atomic_fwd_active_o,
    output logic [DW_ADDR_WIDTH-1:0] atomic_fwd_dw_addr_o,
    output byte_mask_t atomic_fwd_mask_o,

    // Reservation
    output logic sb_coh_lr_valid_o,
    output line_addr_t sb_coh_lr_line_o,
    output logic sb_coh_sc_valid_o,
    input logic coh_sb_resv_valid_i,
    input line_addr_t coh_sb_resv_line_i,

    // Check of the written bytes
    output logic sb_sq_atomic_check_valid_o,
    output atomic_check_t sb_sq_atomic_check_o,
    input logic sq_sb_atomic_check_ready_i,

    // SFENCE.VMA request
    output logic sb_tlb_sfence_valid_o,
    output sfence_req_t sb_tlb_sfence_o,
    input logic tlb_sb_sfence_done_i,

    // Writeback
    output logic sb_agu_wb_valid_o,
    output writeback_t sb_agu_wb_o,
    input logic agu_sb_wb_ready_i,

    // Younger loads held behind a fence
    output logic sb_lq_fence_active_o
);

  typedef enum logic [2:0] {
    SLOT_IDLE        = 3'd0,
    SLOT_ORDER       = 3'd1,
    SLOT_PERFORM     = 3'd2,
    SLOT_CHECK       = 3'd3,
    SLOT_SFENCE_SEND = 3'd4,
    SLOT_SFENCE_WAIT = 3'd5,
    SLOT_WRITEBACK   = 3'd6
  } slot_state_e;

  slot_state_e state_q;
  slot_state_e state_d;
  sb_barrier_t slot_q;
  data_t result_q;
  byte_mask_t written_q;

  logic is_fence;
  logic is_sfence;
  logic is_lr;
  logic is_sc;
  logic is_amo;
  logic fence_orders;
  logic older_drained;
  logic [BANK_INDEX_WIDTH-1:0] slot_dw;
  byte_mask_t access_mask;

  // Decode the held operation
  assign is_fence = slot_q.opcode.op == MEM_FENCE;
  assign is_sfence = slot_q.opcode.op == MEM_SFENCE;
  assign is_lr = slot_q.opcode.op == MEM_LR;
  assign is_sc = slot_q.opcode.op == MEM_SC;
  assign is_amo = slot_q.opcode.op == MEM_AMO;
  assign fence_orders = is_fence && slot_q.opcode.fence_pred[FENCE_W]
      && slot_q.opcode.fence_succ[FENCE_R] && (slot_q.opcode.amo != amo_op_e'(FENCE_MODE_TSO));
  assign slot_dw = slot_q.addr[LINE_OFFSET_WIDTH-1:DW_OFFSET_WIDTH];
  assign access_mask = size_byte_mask(slot_q.opcode.size, slot_q.addr[DW_OFFSET_WIDTH-1:0]);

  // Older stores have left the SQ and the buffer, and so has the operation's own SQ entry
  // The SQ may move the entry of an LR, SC, AMO or SFENCE.VMA out on its commit port. Waiting for
  // it keeps it from reaching the ring as a store once the slot has written back.
  assign older_drained = ring_empty_i && (is_fence ? !sq_ptr_older(
      sq_sb_head_i, slot_q.sq_index
  ) : sq_ptr_older(
      slot_q.sq_index, sq_sb_head_i
  ));
  assign own_entry_o = (state_q == SLOT_ORDER) && !is_fence && (sq_sb_head_i == slot_q.sq_index);

  // Compute the atomic in the WB cycle of its drain
  data_t old_dw;
  data_t new_lanes;
  data_t old_value;
  logic  sc_success;

  assign old_dw = dc_sb_drain_line_wb_i[slot_dw*XLEN+:XLEN];

  rdl_sb_amo u_amo (
      .op_i(slot_q.opcode.op),
      .amo_i(slot_q.opcode.amo),
      .size_i(slot_q.opcode.size),
      .word_high_i(slot_q.addr[DW_OFFSET_WIDTH-1]),
      .old_dw_i(old_dw),
      .operand_i(slot_q.data),
      .new_lanes_o(new_lanes),
      .old_value_o(old_value)
  );

  assign sc_success = coh_sb_resv_valid_i
      && (coh_sb_resv_line_i == slot_q.addr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH]);
  assign atomic_write_lanes_o = new_lanes;
  assign atomic_write_mask_o = (is_amo || (is_sc && sc_success)) ? access_mask : '0;

  // Ask for the drain slot with the one doubleword
  assign atomic_drain_valid_o = (state_q == SLOT_PERFORM);
  assign atomic_drain_line_o = slot_q.addr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH];
  assign atomic_drain_banks_o = BANK_COUNT'(1) << slot_dw;

  // Hold younger overlapping loads until the atomic has written
  assign atomic_fwd_active_o = (is_sc || is_amo)
      && ((state_q == SLOT_ORDER) || (state_q == SLOT_PERFORM));
  assign atomic_fwd_dw_addr_o = slot_q.addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH];
  assign atomic_fwd_mask_o = access_mask;

  // Set and clear the reservation
  logic performed;

  assign performed = (state_q == SLOT_PERFORM) && atomic_drain_done_i;
  assign sb_coh_lr_valid_o = performed && is_lr;
  assign sb_coh_lr_line_o = slot_q.addr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH];
  assign sb_coh_sc_valid_o = performed && is_sc;

  // Present the written bytes for the check
  assign sb_sq_atomic_check_valid_o = (state_q == SLOT_CHECK);
  assign sb_sq_atomic_check_o = '{
          sq_index: slot_q.sq_index,
          dw_addr: slot_q.addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH],
          byte_mask: written_q,
          lanes: slot_q.data,
          mdp_index: slot_q.mdp_index
      };

  // Send the SFENCE.VMA for one cycle
  assign sb_tlb_sfence_valid_o = (state_q == SLOT_SFENCE_SEND);
  assign sb_tlb_sfence_o = '{
          vaddr_given: slot_q.opcode.fence_pred[SFENCE_RS1_GIVEN],
          asid_given: slot_q.opcode.fence_pred[SFENCE_RS2_GIVEN],
          vpn: slot_q.addr[ADDR_WIDTH-1:PAGE_OFFSET_WIDTH],
          asid: slot_q.data[ASID_WIDTH-1:0]
      };

  // Write back
  assign sb_agu_wb_valid_o = (state_q == SLOT_WRITEBACK);
  assign sb_agu_wb_o = '{
          rob_tag: slot_q.rob_tag,
          exception: 1'b0,
          cause: CAUSE_LOAD_ACCESS,
          data: result_q
      };

  assign busy_o = (state_q != SLOT_IDLE);
  assign sb_lq_fence_active_o = (fence_orders || is_sfence) && (state_q != SLOT_IDLE);

  // Step the slot
  always_comb begin
    state_d = state_q;
    case (state_q)
      SLOT_IDLE: begin
        if (top_sb_barrier_valid_i) begin
          state_d = SLOT_ORDER;
        end
      end
      SLOT_ORDER: begin
        if (is_fence && !fence_orders) begin
          state_d = SLOT_WRITEBACK;
        end else if (older_drained) begin
          if (is_fence) begin
            state_d = SLOT_WRITEBACK;
          end else if (is_sfence) begin
            state_d = SLOT_SFENCE_SEND;
          end else begin
            state_d = SLOT_PERFORM;
          end
        end
      end
      SLOT_PERFORM: begin
        if (atomic_drain_done_i) begin
          state_d = is_lr ? SLOT_WRITEBACK : SLOT_CHECK;
        end
      end
      SLOT_CHECK: begin
        if (sq_sb_atomic_check_ready_i) begin
          state_d = SLOT_WRITEBACK;
        end
      end
      SLOT_SFENCE_SEND: begin
        state_d = SLOT_SFENCE_WAIT;
      end
      SLOT_SFENCE_WAIT: begin
        if (tlb_sb_sfence_done_i) begin
          state_d = SLOT_WRITEBACK;
        end
      end
      default: begin
        if (agu_sb_wb_ready_i) begin
          state_d = SLOT_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SLOT_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Capture the record at commit
  logic capture;

  assign capture = (state_q == SLOT_IDLE) && top_sb_barrier_valid_i;

  // The operand is replaced by the written lanes once the atomic has performed, because the check
  // needs them and the operand is not read again.
  always_ff @(posedge clk_i) begin
    if (capture) begin
      slot_q.rob_tag <= top_sb_barrier_i.rob_tag;
      slot_q.opcode <= top_sb_barrier_i.opcode;
      slot_q.sq_index <= top_sb_barrier_i.sq_index;
      slot_q.mdp_index <= top_sb_barrier_i.mdp_index;
      slot_q.addr <= top_sb_barrier_i.addr;
    end
    if (capture) begin
      slot_q.data <= top_sb_barrier_i.data;
    end else if (performed) begin
      slot_q.data <= new_lanes;
    end
  end

  // Keep the result and the written bytes
  always_ff @(posedge clk_i) begin
    if (capture) begin
      result_q <= '0;
    end else if (performed) begin
      result_q <= is_sc ? XLEN'(!sc_success) : old_value;
    end
    if (performed) begin
      written_q <= atomic_write_mask_o;
    end
  end

endmodule
