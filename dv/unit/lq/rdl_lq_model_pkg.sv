// Load queue reference model

package rdl_lq_model_pkg;
  import rdl_pkg::*;

  typedef enum int {
    M_ADDR_WAIT,
    M_READY,
    M_IN_FLIGHT,
    M_WAITING,
    M_PERFORMED,
    M_FAULTED,
    M_COMMIT_WAIT
  } model_state_e;

  // Wake-up levels, with SQ positions as sequence numbers
  typedef struct {
    bit unknown_valid;
    longint unknown_seq;
    longint sq_head_seq;
    bit [SQ_DEPTH-1:0] data_valid;
    bit [SB_DEPTH-1:0] sb_valid;
    bit [MSHR_COUNT-1:0] mshr_busy;
    longint retire_seq;
    bit color_enable;
    int global_color;
    bit [LQ_DEPTH-1:0] replay;
    bit fence_active;
  } levels_t;

  typedef struct {
    model_state_e state;
    lq_info_t info;
    longint boundary_seq;
    addr_t addr;
    bit addr_fault;
    wait_event_e wait_kind;
    int wait_id;
    longint wait_store_seq;
    bit color_valid;
    int color;
    bit ordered;
    bit marked;
    bit oldest;
    byte_mask_t exception;
    byte_mask_t byte_mask;
    data_t lanes;
    color_t issue_color;
    mdp_index_t setter;
    color_t setter_color;
  } entry_t;

  typedef struct {
    bit valid;
    longint seq;
    bit performed;
    bit exception;
    wait_event_e wait_kind;
    int wait_id;
    longint wait_store_seq;
    addr_t addr;
    byte_mask_t byte_mask;
    data_t lanes;
    logic [PPN_WIDTH-1:0] second_ppn;
    color_t issue_color;
    bit ordered;
    bit marked;
  } result_in_t;

  typedef struct {
    bit valid;
    longint seq;
    addr_t addr;
    bit addr_fault;
  } park_in_t;

  typedef struct {
    bit valid;
    lq_info_t info;
    longint boundary_seq;
  } alloc_in_t;

  // Everything that reaches the queue in one cycle
  typedef struct {
    alloc_in_t alloc[DISPATCH_WIDTH];
    park_in_t park[PIPE_COUNT];
    bit grant[PIPE_COUNT];
    longint grant_seq[PIPE_COUNT];
    result_in_t result[PIPE_COUNT];
    int retire_count;
    bit flush_valid;
    longint flush_seq;
    bit color_valid[DISPATCH_WIDTH];
    longint color_seq[DISPATCH_WIDTH];
    int color[DISPATCH_WIDTH];
    bit [LQ_DEPTH-1:0] mark;
    byte_mask_t set[LQ_DEPTH];
    byte_mask_t clear[LQ_DEPTH];
    bit setter_valid[LQ_DEPTH];
    mdp_index_t setter[LQ_DEPTH];
    color_t setter_color[LQ_DEPTH];
    bit wb_done;
  } cycle_in_t;

  function automatic lq_ptr_t seq_to_lq_ptr(longint seq);
    lq_ptr_t ptr;
    ptr.index = LQ_INDEX_WIDTH'(seq % LQ_DEPTH);
    ptr.wrap  = 1'((seq / LQ_DEPTH) % 2);
    return ptr;
  endfunction

  function automatic sq_ptr_t seq_to_sq_ptr(longint seq);
    sq_ptr_t ptr;
    ptr.index = SQ_INDEX_WIDTH'(seq % SQ_DEPTH);
    ptr.wrap  = 1'((seq / SQ_DEPTH) % 2);
    return ptr;
  endfunction

  class lq_model;
    entry_t entries[longint];
    longint head_seq;
    longint tail_seq;
    bit atomic_pending;
    // The head moved in the last cycle
    bit retired_last;
    // Second-part page numbers of the page-crossing loads that hold a side table entry
    logic [PPN_WIDTH-1:0] side_ppn[longint];
    // Side table room and oldest load-class entry of the cycle being stepped
    int side_free_after_take;
    longint side_oldest;

    function new();
      reset();
    endfunction

    function void reset();
      entries.delete();
      side_ppn.delete();
      side_free_after_take = SIDE_TABLE_DEPTH;
      side_oldest = -1;
      retired_last = 1'b0;
      head_seq = 0;
      tail_seq = 0;
      atomic_pending = 1'b0;
    endfunction

    // Operation kinds
    function bit is_load(longint seq);
      return entries[seq].info.opcode.op == MEM_LOAD;
    endfunction

    function bit is_atomic(longint seq);
      return entries[seq].info.opcode.op inside {MEM_LR, MEM_SC, MEM_AMO};
    endfunction

    function bit is_load_class(longint seq);
      return entries[seq].info.opcode.op inside {MEM_LOAD, MEM_LR, MEM_AMO};
    endfunction

    // Oldest load, LR or AMO in the queue, else -1
    function longint oldest_load();
      for (longint entry = head_seq; entry < tail_seq; entry++) begin
        if (is_load_class(entry)) return entry;
      end
      return -1;
    endfunction

    // The second part of the load lies in the next page
    function bit crosses_page(longint seq, addr_t addr);
      return (addr[11:3] == '1) &&
          (int'(addr[2:0]) + (1 << int'(entries[seq].info.opcode.size)) > 8);
    endfunction

    // A page-crossing load may take a side table entry when two are free, or the last one when
    // it is the oldest load-class entry
    function bit side_room(longint seq, int free, longint oldest);
      return (free >= 2) || ((free >= 1) && (seq == oldest));
    endfunction

    function bit is_sfence(longint seq);
      return entries[seq].info.opcode.op == MEM_SFENCE;
    endfunction

    // FENCE.TSO (mode 1) does not order W before R
    function bit is_store_load_fence(longint seq);
      mem_opcode_t opcode;
      opcode = entries[seq].info.opcode;
      return opcode.op == MEM_FENCE && opcode.fence_pred[0] && opcode.fence_succ[1] &&
          opcode.amo != amo_op_e'(1);
    endfunction

    function bit commits(longint seq);
      return !is_load(seq);
    endfunction

    // A load waits behind any older ordering FENCE or SFENCE.VMA, an atomic behind an older
    // SFENCE.VMA, and everything while a committed barrier waits
    function bit held(longint seq, levels_t levels);
      if (levels.fence_active) return 1'b1;
      for (longint older = head_seq; older < seq; older++) begin
        if (is_sfence(older)) return 1'b1;
        if (!is_atomic(seq) && is_store_load_fence(older)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function int occupancy();
      return int'(tail_seq - head_seq);
    endfunction

    function bit complete(longint seq);
      return entries[seq].state inside {M_PERFORMED, M_FAULTED, M_COMMIT_WAIT};
    endfunction

    // No store older than the load has an unknown address, or its color is low enough
    // A load that crosses a doubleword is never eligible by its color
    function bit eligible(longint seq, levels_t levels);
      return eligible_unless_held(seq, levels, held(seq, levels));
    endfunction

    // The queue decides with the barriers of the cycle, before that cycle's retire and flush
    function bit eligible_unless_held(longint seq, levels_t levels, bit held_now);
      if (held_now) return 1'b0;
      return is_atomic(
          seq
      ) || !levels.unknown_valid || (levels.unknown_seq >= entries[seq].boundary_seq) ||
          (levels.color_enable && entries[seq].color_valid &&
           entries[seq].color <= levels.global_color);
    endfunction

    // Held back by its color alone
    function bit color_held(longint seq, levels_t levels);
      return entries[seq].state == M_READY && is_load(seq) && !held(seq, levels) &&
          levels.unknown_valid && (levels.unknown_seq < entries[seq].boundary_seq) &&
          entries[seq].color_valid && entries[seq].color > levels.global_color;
    endfunction

    // Every older store has retired and been checked
    function bit final_status(longint seq, levels_t levels);
      return levels.retire_seq >= entries[seq].boundary_seq;
    endfunction

    // Performed after every older store address was known
    function bit ordered(longint seq);
      return entries[seq].state == M_PERFORMED && entries[seq].ordered;
    endfunction

    // An ordered load replays only when marked while not oldest. Any other load follows the
    // retire check, whose decision the testbench drives.
    function bit replay_cause(longint seq, levels_t levels);
      if (ordered(seq)) return entries[seq].marked && !entries[seq].oldest;
      return levels.replay[seq%LQ_DEPTH];
    endfunction

    function bit may_retire(longint seq, levels_t levels);
      if (commits(seq)) return complete(seq);
      return complete(
          seq
      ) && (final_status(
          seq, levels
      ) || ordered(
          seq
      )) && !replay_cause(
          seq, levels
      );
    endfunction

    function bit released(wait_event_e kind, int id, longint store_seq, bit entry_eligible,
                          levels_t levels, bit entry_side_room = 1'b0);
      case (kind)
        WAIT_FILL: return !levels.mshr_busy[id];
        WAIT_MSHR_FREE: return levels.mshr_busy != '1;
        WAIT_STORE_DATA:
        return levels.data_valid[store_seq%SQ_DEPTH] || (store_seq < levels.sq_head_seq);
        WAIT_SQ_LEAVE: return store_seq < levels.sq_head_seq;
        WAIT_SB_DRAIN: return !levels.sb_valid[id];
        WAIT_ELIGIBLE: return entry_eligible;
        WAIT_SIDE_TABLE: return entry_side_room;
        default: return 1'b1;
      endcase
    endfunction

    // Three oldest replay candidates. A pick past the address pipes can only go to the load
    // pipe, so it is offered only when it is a plain load.
    function void candidates(levels_t levels, output bit valid[PIPE_COUNT],
                             output longint seq[PIPE_COUNT]);
      int found;
      found = 0;
      for (int pick = 0; pick < PIPE_COUNT; pick++) begin
        valid[pick] = 1'b0;
        seq[pick]   = -1;
      end
      for (longint entry = head_seq; entry < tail_seq; entry++) begin
        if (found < PIPE_COUNT && entries[entry].state == M_READY && eligible(entry, levels)) begin
          valid[found] = (found < ADDR_PIPE_COUNT) || is_load(entry);
          seq[found]   = entry;
          found++;
        end
      end
      for (int pick = 0; pick < PIPE_COUNT; pick++) begin
        if (!valid[pick]) seq[pick] = -1;
      end
    endfunction

    // Oldest entry that may not retire, else the tail; entries retiring now are skipped
    function longint ready_seq(levels_t levels, int retiring);
      for (longint entry = head_seq + retiring; entry < tail_seq; entry++) begin
        if (!may_retire(entry, levels)) return entry;
      end
      return tail_seq;
    endfunction

    // Oldest final performed entry that must replay, else -1. Entries that could retire in the
    // last cycle are skipped, because the core may be retiring them on that status.
    function longint replay_seq(levels_t levels, int retiring, bit [LQ_DEPTH-1:0] allowed_before);
      for (longint entry = head_seq + retiring; entry < tail_seq; entry++) begin
        if (entries[entry].state == M_PERFORMED && final_status(
                entry, levels
            ) && replay_cause(
                entry, levels
            ) && !allowed_before[entry%LQ_DEPTH]) begin
          return entry;
        end
      end
      return -1;
    endfunction

    // Entries that may retire in this cycle, free entries and entries retiring now included
    function bit [LQ_DEPTH-1:0] retire_allowed(levels_t levels, int retiring);
      bit [LQ_DEPTH-1:0] allowed;
      allowed = '1;
      for (longint entry = head_seq + retiring; entry < tail_seq; entry++) begin
        if (!may_retire(entry, levels)) allowed[entry%LQ_DEPTH] = 1'b0;
      end
      return allowed;
    endfunction

    // Apply one clock edge
    function void step(cycle_in_t in, levels_t levels);
      bit result_hit[longint];
      longint head_before;
      bit pending_before;
      bit retired_before;
      bit held_before[longint];

      foreach (entries[entry]) held_before[entry] = held(entry, levels);
      side_oldest = oldest_load();
      side_free_after_take = SIDE_TABLE_DEPTH - side_ppn.size();

      // Retire the oldest entries, and keep a committed atomic until its writeback
      head_before = head_seq;
      pending_before = atomic_pending;
      retired_before = retired_last;
      retired_last = in.retire_count > 0;
      if (in.wb_done) atomic_pending = 1'b0;
      for (int slot = 0; slot < in.retire_count; slot++) begin
        if (!entries.exists(head_seq) || !complete(head_seq)) begin
          $fatal(1, "model: retire of entry %0d that is not complete", head_seq);
        end
        if (is_atomic(head_seq)) atomic_pending = 1'b1;
        entries.delete(head_seq);
        side_ppn.delete(head_seq);
        head_seq++;
      end

      // Drop everything from the flush point
      if (in.flush_valid) begin
        for (longint entry = in.flush_seq; entry < tail_seq; entry++) begin
          entries.delete(entry);
          side_ppn.delete(entry);
        end
        tail_seq = in.flush_seq;
      end

      // Page-crossing loads performed now take their side table entries
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        result_in_t result;
        result = in.result[pipe];
        if (result.valid && entries.exists(
                result.seq
            ) && result.performed && !result.exception && is_load(
                result.seq
            ) && crosses_page(
                result.seq, result.addr
            )) begin
          side_ppn[result.seq] = result.second_ppn;
          side_free_after_take--;
        end
      end
      if (side_ppn.size() > SIDE_TABLE_DEPTH) begin
        $fatal(1, "model: %0d side table entries in use", side_ppn.size());
      end

      // Pipe results
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        result_in_t result;
        result = in.result[pipe];
        if (result.valid && entries.exists(result.seq)) begin
          result_hit[result.seq] = 1'b1;
          entries[result.seq].addr = result.addr;
          entries[result.seq].ordered = result.performed && result.ordered && !commits(result.seq);
          if (result.exception) begin
            entries[result.seq].state = M_FAULTED;
          end else if (result.performed && commits(result.seq)) begin
            entries[result.seq].state = M_COMMIT_WAIT;
          end else if (result.performed) begin
            entries[result.seq].state = M_PERFORMED;
            // A split load read its first part two cycles before its result, so it is oldest
            // only if the head did not move in the last cycle either
            entries[result.seq].oldest = (result.seq == head_before) && !pending_before &&
                !((int'(result.addr[2:0]) + (1 << int'(entries[result.seq].info.opcode.size)) > 8) &&
                  retired_before);
            entries[result.seq].byte_mask = result.byte_mask;
            entries[result.seq].lanes = result.lanes;
            entries[result.seq].issue_color = result.issue_color;
            if (result.marked) entries[result.seq].marked = 1'b1;
          end else begin
            entries[result.seq].wait_kind = result.wait_kind;
            entries[result.seq].wait_id = result.wait_id;
            entries[result.seq].wait_store_seq = result.wait_store_seq;
            entries[result.seq].state = M_WAITING;
            if (released(
                    result.wait_kind,
                    result.wait_id,
                    result.wait_store_seq,
                    eligible_unless_held(
                        result.seq, levels, held_before[result.seq]
                    ),
                    levels,
                    side_room(
                        result.seq, side_free_after_take, side_oldest)
                )) begin
              entries[result.seq].state = M_READY;
            end
          end
        end
      end

      // Parked operands
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (in.park[pipe].valid && entries.exists(in.park[pipe].seq)) begin
          entries[in.park[pipe].seq].state = is_sfence(in.park[pipe].seq) ? M_COMMIT_WAIT : M_READY;
          entries[in.park[pipe].seq].addr = in.park[pipe].addr;
          entries[in.park[pipe].seq].addr_fault = in.park[pipe].addr_fault;
        end
      end

      // Granted candidates
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (in.grant[pipe] && entries.exists(in.grant_seq[pipe])) begin
          entries[in.grant_seq[pipe]].state = M_IN_FLIGHT;
        end
      end

      // Release held waits
      foreach (entries[entry]) begin
        if (entries[entry].state == M_WAITING && !result_hit.exists(entry)) begin
          if (released(
                  entries[entry].wait_kind,
                  entries[entry].wait_id,
                  entries[entry].wait_store_seq,
                  eligible_unless_held(
                      entry, levels, held_before[entry]
                  ),
                  levels,
                  side_room(
                      entry, side_free_after_take, side_oldest)
              )) begin
            entries[entry].state = M_READY;
          end
        end
      end

      // Marks and exception bits from the retire check
      foreach (entries[entry]) begin
        if (in.mark[entry%LQ_DEPTH]) entries[entry].marked = 1'b1;
        entries[entry].exception = (entries[entry].exception & ~in.clear[entry%LQ_DEPTH]) |
            in.set[entry%LQ_DEPTH];
        if (in.setter_valid[entry%LQ_DEPTH]) begin
          entries[entry].setter = in.setter[entry%LQ_DEPTH];
          entries[entry].setter_color = in.setter_color[entry%LQ_DEPTH];
        end
      end

      // Colors from the predictor, seen by eligibility from the next cycle
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (in.color_valid[slot] && entries.exists(in.color_seq[slot])) begin
          entries[in.color_seq[slot]].color_valid = 1'b1;
          entries[in.color_seq[slot]].color = in.color[slot];
        end
      end

      // Allocate at the new tail
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (in.alloc[slot].valid) begin
          entry_t fresh;
          fresh.info = in.alloc[slot].info;
          fresh.state = (fresh.info.opcode.op == MEM_FENCE) ? M_COMMIT_WAIT : M_ADDR_WAIT;
          fresh.boundary_seq = in.alloc[slot].boundary_seq;
          fresh.addr = '0;
          fresh.addr_fault = 1'b0;
          fresh.wait_kind = WAIT_NONE;
          fresh.wait_id = 0;
          fresh.wait_store_seq = 0;
          fresh.color_valid = 1'b0;
          fresh.color = 0;
          fresh.ordered = 1'b0;
          fresh.marked = 1'b0;
          fresh.oldest = 1'b0;
          fresh.exception = '0;
          fresh.byte_mask = '0;
          fresh.lanes = '0;
          fresh.issue_color = '0;
          fresh.setter = '0;
          fresh.setter_color = '0;
          entries[tail_seq] = fresh;
          tail_seq++;
        end
      end

      if (occupancy() > LQ_DEPTH || occupancy() < 0) begin
        $fatal(1, "model: occupancy %0d out of range", occupancy());
      end
    endfunction
  endclass

endpackage
