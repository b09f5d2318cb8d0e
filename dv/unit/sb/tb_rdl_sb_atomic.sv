// Store buffer atomics and fences testbench

module tb_rdl_sb_atomic;
  import rdl_pkg::*;
  import rdl_unit_result_pkg::*;

  localparam int unsigned PIPE_LATENCY = 3;
  localparam int unsigned LINE_POOL_SIZE = 2;
  localparam int unsigned MAX_ERRORS = 8;
  localparam int unsigned LINE_DW_COUNT = LINE_BYTES / DW_BYTES;
  localparam int unsigned EDGE_COUNT = 10;
  localparam int unsigned IDLE_FENCE_LIMIT = 3;
  localparam int unsigned PERFORM_LIMIT = 400;

  typedef enum int {
    KIND_LR,
    KIND_SC,
    KIND_AMO,
    KIND_FENCE,
    KIND_SFENCE
  } kind_e;

  // Expected outcome of one committed operation
  typedef struct {
    kind_e kind;
    sb_barrier_t record;
    bit orders;
    bit sc_success;
    data_t result;
    byte_mask_t written;
    data_t lanes;
  } expect_t;

  // Store waiting in the SQ model
  typedef struct {
    sb_commit_t commit;
    sq_ptr_t index;
  } sq_store_t;

  // Knobs of one test case
  string test_name;
  int unsigned op_count;
  int unsigned grant_percent;
  int unsigned done_percent;
  int unsigned ready_percent;
  int unsigned lost_percent;
  int unsigned reset_percent;
  bit kinds_enabled[kind_e];

  `include "tb_rdl_sb_ports.svh"

  // Cache side of the drain pipeline
  bit dc_read_q;
  bit dc_write_q;

  // No cache reports a lost way here
  assign dc_way_drop_i = '0;

  // Second ALU for the sweep of every operation over the edge values
  mem_op_e sweep_op;
  amo_op_e sweep_amo;
  mem_size_e sweep_size;
  logic sweep_high;
  data_t sweep_old;
  data_t sweep_operand;
  data_t sweep_lanes;
  data_t sweep_value;

  rdl_sb_amo u_sweep_amo (
      .op_i(sweep_op),
      .amo_i(sweep_amo),
      .size_i(sweep_size),
      .word_high_i(sweep_high),
      .old_dw_i(sweep_old),
      .operand_i(sweep_operand),
      .new_lanes_o(sweep_lanes),
      .old_value_o(sweep_value)
  );

  // Memory as the cache holds it, and as program order leaves it
  logic [7:0] memory_cache[string];
  logic [7:0] memory_program[string];
  int unsigned memory_seed;
  line_addr_t line_pool[LINE_POOL_SIZE];
  data_t edge_values[EDGE_COUNT];

  // SQ model: retired stores not yet in the buffer, and the pointers
  sq_store_t sq_stores[$];
  sq_ptr_t sq_alloc;
  sq_ptr_t sq_head;
  bit sq_holds_barrier;
  bit sq_presents_barrier;
  int n_own_dropped;

  // Drain pipe model
  bit drain_in_flight;
  int drain_result_cycle;
  line_addr_t drain_line;
  logic [BANK_COUNT-1:0] drain_banks;
  sb_index_t drain_index;

  // Reservation model standing in for the coherence agent
  bit resv_valid;
  line_addr_t resv_line;

  // TLB model
  int sfence_done_cycle;
  int sfence_requests;

  // Operation handed to the commit port
  bit pending_valid;
  expect_t pending_op;

  // Operation in the slot
  bit busy;
  bit drain_atomic;
  expect_t current;
  int commit_cycle;
  bit performed;
  bit checked;
  int check_cycle;
  int lr_pulses;
  int sc_pulses;
  int wb_count;

  // Forwarding lookups, answered in the next cycle
  bit [PIPE_COUNT-1:0] fwd_pending;
  bit [PIPE_COUNT-1:0] fwd_hazard;

  int cycle;
  int errors;
  bit in_reset;

  // Coverage counters
  int n_amo[amo_op_e][mem_size_e];
  int n_sc_success;
  int n_sc_fail_lost;
  int n_sc_fail_other;
  int n_lr;
  int n_fence_wait;
  int n_fence_free;
  int n_sfence;
  int n_fwd_hazard;
  int n_load_pipe_hazard;
  int n_check_stall;
  int n_resets;

  `include "tb_rdl_sb_steps.svh"

  function automatic string byte_key(logic [PADDR_WIDTH-1:0] byte_addr);
    return $sformatf("%h", byte_addr);
  endfunction

  // Bytes never written hold a fixed pattern of their address
  function automatic logic [7:0] initial_byte(logic [PADDR_WIDTH-1:0] byte_addr);
    return 8'((byte_addr * 37) ^ (byte_addr >> 7) ^ memory_seed);
  endfunction

  function automatic data_t cache_dw(logic [PADDR_WIDTH-1:0] dw_base);
    data_t value;
    string key;
    for (int b = 0; b < DW_BYTES; b++) begin
      key = byte_key(dw_base + PADDR_WIDTH'(b));
      value[8*b+:8] = memory_cache.exists(key) ? memory_cache[key] :
          initial_byte(dw_base + PADDR_WIDTH'(b));
    end
    return value;
  endfunction

  function automatic data_t program_dw(logic [PADDR_WIDTH-1:0] dw_base);
    data_t value;
    string key;
    for (int b = 0; b < DW_BYTES; b++) begin
      key = byte_key(dw_base + PADDR_WIDTH'(b));
      value[8*b+:8] = memory_program.exists(key) ? memory_program[key] :
          initial_byte(dw_base + PADDR_WIDTH'(b));
    end
    return value;
  endfunction

  // Reference ALU, written on signed and unsigned integers of the operation's width
  function automatic longint unsigned reference_amo(amo_op_e amo, bit word, longint unsigned old,
                                                    longint unsigned operand);
    longint signed   old_signed;
    longint signed   operand_signed;
    longint unsigned old_unsigned;
    longint unsigned operand_unsigned;
    longint unsigned result;
    if (word) begin
      old_signed = longint'(int'(old[31:0]));
      operand_signed = longint'(int'(operand[31:0]));
      old_unsigned = {32'd0, old[31:0]};
      operand_unsigned = {32'd0, operand[31:0]};
    end else begin
      old_signed = longint'(old);
      operand_signed = longint'(operand);
      old_unsigned = old;
      operand_unsigned = operand;
    end
    case (amo)
      AMO_SWAP: result = operand_unsigned;
      AMO_ADD:  result = old_unsigned + operand_unsigned;
      AMO_XOR:  result = old_unsigned ^ operand_unsigned;
      AMO_AND:  result = old_unsigned & operand_unsigned;
      AMO_OR:   result = old_unsigned | operand_unsigned;
      AMO_MIN:  result = (old_signed < operand_signed) ? old_unsigned : operand_unsigned;
      AMO_MAX:  result = (old_signed > operand_signed) ? old_unsigned : operand_unsigned;
      AMO_MINU: result = (old_unsigned < operand_unsigned) ? old_unsigned : operand_unsigned;
      default:  result = (old_unsigned > operand_unsigned) ? old_unsigned : operand_unsigned;
    endcase
    if (word) result = {32'd0, result[31:0]};
    return result;
  endfunction

  function automatic data_t pick_value();
    if (chance(70)) return edge_values[$urandom_range(0, EDGE_COUNT-1)];
    return {$urandom, $urandom};
  endfunction

  task automatic drive_idle();
    idle_commit_and_drain();
    dc_sb_drain_start_ready_i = 1'b1;
    dc_sb_drain_done_i = dc_write_q;
    agu_sb_fwd_valid_tag_i = '0;
    agu_sb_fwd_tag_i = '0;
    top_sb_barrier_valid_i = 1'b0;
    top_sb_barrier_i = '0;
    sq_sb_atomic_check_ready_i = 1'b0;
    tlb_sb_sfence_done_i = 1'b0;
    agu_sb_wb_ready_i = 1'b0;
    for (int b = 0; b < LINE_BYTES; b++) begin
      dc_sb_drain_line_wb_i[8*b+:8] = 8'($urandom);
    end
  endtask

  task automatic model_reset();
    sq_stores.delete();
    sq_alloc = '0;
    sq_head = '0;
    sq_holds_barrier = 1'b0;
    drain_in_flight = 1'b0;
    drain_result_cycle = -1;
    dc_read_q = 1'b0;
    dc_write_q = 1'b0;
    resv_valid = 1'b0;
    sfence_done_cycle = -1;
    busy = 1'b0;
    fwd_pending = '0;
    // The cache forgets its lines in a reset, and program order restarts from them
    memory_program = memory_cache;
  endtask

  // Retire a store into the SQ model and program order
  task automatic retire_store(logic [PADDR_WIDTH-1:0] addr, mem_size_e size, data_t value);
    sq_store_t store;
    store.commit.dw_addr = addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH];
    store.commit.byte_mask = size_byte_mask(size, addr[DW_OFFSET_WIDTH-1:0]);
    store.commit.lanes = value << (8 * addr[DW_OFFSET_WIDTH-1:0]);

    // Commit with no known way, so the head takes a lookup in the pipe
    store.commit.way = '0;
    store.index = sq_alloc;
    sq_alloc = sq_ptr_add(sq_alloc, 1);
    for (int b = 0; b < DW_BYTES; b++) begin
      if (store.commit.byte_mask[b]) begin
        memory_program[byte_key({store.commit.dw_addr, 3'(b)})] = store.commit.lanes[8*b+:8];
      end
    end
    sq_stores.push_back(store);
  endtask

  function automatic logic [PADDR_WIDTH-1:0] random_addr(mem_size_e size);
    logic [DW_OFFSET_WIDTH-1:0] offset;
    offset = DW_OFFSET_WIDTH'($urandom) & ~DW_OFFSET_WIDTH'((1 << size) - 1);
    return {line_pool[$urandom_range(0, LINE_POOL_SIZE-1)], BANK_INDEX_WIDTH'($urandom), offset};
  endfunction

  // Build one operation record
  function automatic expect_t make_op(kind_e kind);
    expect_t op;
    mem_opcode_t opcode;
    opcode = '0;
    op.kind = kind;
    opcode.size = chance(50) ? SIZE_WORD : SIZE_DOUBLE;
    opcode.aq = 1'($urandom);
    opcode.rl = 1'($urandom);
    op.record.rob_tag = rob_tag_t'($urandom);
    op.record.mdp_index = mdp_index_t'($urandom);
    op.record.data = pick_value();
    op.record.addr = ADDR_WIDTH'(random_addr(opcode.size));
    case (kind)
      KIND_LR: opcode.op = MEM_LR;
      KIND_SC: opcode.op = MEM_SC;
      KIND_AMO: begin
        opcode.op  = MEM_AMO;
        opcode.amo = amo_op_e'($urandom_range(0, 8));
      end
      KIND_FENCE: begin
        opcode.op = MEM_FENCE;
        opcode.size = SIZE_BYTE;
        opcode.fence_pred = 4'($urandom);
        opcode.fence_succ = 4'($urandom);
        if (chance(20)) begin
          opcode.fence_pred = 4'b0011;
          opcode.fence_succ = 4'b0011;
          opcode.amo = amo_op_e'(FENCE_MODE_TSO);
        end
      end
      default: begin
        opcode.op = MEM_SFENCE;
        opcode.fence_pred = 4'($urandom_range(0, 3));
        op.record.addr = ADDR_WIDTH'({$urandom, $urandom});
      end
    endcase
    op.record.opcode = opcode;
    return op;
  endfunction

  // Expected outcome from program order as it stands just before the commit
  function automatic expect_t finish_op(expect_t op);
    logic [PADDR_WIDTH-1:0] addr;
    data_t old_dw;
    longint unsigned old_value;
    longint unsigned written;
    bit word;
    op.record.sq_index = sq_alloc;
    op.orders = (op.kind == KIND_FENCE) && op.record.opcode.fence_pred[FENCE_W]
        && op.record.opcode.fence_succ[FENCE_R]
        && (op.record.opcode.amo != amo_op_e'(FENCE_MODE_TSO));
    op.written = '0;
    op.lanes = '0;
    op.sc_success = 1'b0;
    op.result = '0;
    if (!(op.kind inside {KIND_LR, KIND_SC, KIND_AMO})) return op;
    addr = op.record.addr[PADDR_WIDTH-1:0];
    word = op.record.opcode.size == SIZE_WORD;
    old_dw = program_dw({addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH], 3'b000});
    old_value = word ? longint'(int'(old_dw[8*addr[2:0]+:32])) : old_dw;
    if (op.kind == KIND_LR) begin
      op.result = old_value;
      return op;
    end
    if (op.kind == KIND_SC) begin
      op.sc_success = resv_valid && (resv_line == addr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH]);
      op.result = op.sc_success ? '0 : 64'd1;
      written = op.record.data;
    end else begin
      op.result = old_value;
      written = reference_amo(
          op.record.opcode.amo,
          word,
          word ? {32'd0, old_dw[8*addr[2:0]+:32]} : old_dw,
          op.record.data
      );
    end
    if (op.kind == KIND_AMO || op.sc_success) begin
      op.written = size_byte_mask(op.record.opcode.size, addr[DW_OFFSET_WIDTH-1:0]);
      op.lanes   = word ? (written << (8 * addr[2:0])) : written;
    end
    return op;
  endfunction

  // Apply the atomic's bytes to program order
  task automatic program_write(expect_t op);
    logic [PADDR_WIDTH-1:0] dw_base;
    dw_base = {op.record.addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH], 3'b000};
    for (int b = 0; b < DW_BYTES; b++) begin
      if (op.written[b]) memory_program[byte_key(dw_base+PADDR_WIDTH'(b))] = op.lanes[8*b+:8];
    end
  endtask

  // Older stores have all reached the cache
  function automatic bit cache_matches_program();
    foreach (memory_program[key]) begin
      if (!memory_cache.exists(key) || memory_cache[key] !== memory_program[key]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit hazard_expected(fwd_req_t req);
    byte_mask_t mask;
    if (!busy || performed) return 1'b0;
    if (!(current.kind inside {KIND_SC, KIND_AMO})) return 1'b0;
    if (cycle <= commit_cycle) return 1'b0;
    mask = size_byte_mask(current.record.opcode.size, current.record.addr[DW_OFFSET_WIDTH-1:0]);
    return (req.paddr[PADDR_WIDTH-1:DW_OFFSET_WIDTH]
            == current.record.addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH])
        && ((req.byte_mask & mask) != '0);
  endfunction

  task automatic step();
    bit grant;
    bit result_now;
    bit done;
    bit commit_fire;
    bit own_offer;
    bit own_free;
    bit [PIPE_COUNT-1:0] fwd_now;
    bit [PIPE_COUNT-1:0] hazard_now;
    bit atomic_ask;
    bit check_fire;
    bit wb_fire;
    line_addr_t result_line;
    logic [BANK_COUNT-1:0] result_banks;

    drive_idle();

    for (int m = 0; m < MSHR_COUNT; m++) begin
      if (chance(20)) mshr_sb_busy_i[m] = ~mshr_sb_busy_i[m];
    end

    // Drain result at WB, with the old doublewords of the granted banks
    result_now = drain_in_flight && (drain_result_cycle == cycle);
    done = 1'b0;
    if (result_now) begin
      int outcome;
      agu_sb_drain_result_valid_wb_i = 1'b1;
      agu_sb_drain_result_wb_i.index = drain_index;
      outcome = $urandom_range(0, 99);
      if (outcome < int'(done_percent)) begin
        agu_sb_drain_result_wb_i.done = 1'b1;
        agu_sb_drain_way_wb_i = '{known: !drain_atomic, way: '0};
        done = 1'b1;
        for (int dw = 0; dw < LINE_DW_COUNT; dw++) begin
          if (drain_banks[dw]) begin
            dc_sb_drain_line_wb_i[dw*XLEN+:XLEN] = cache_dw({drain_line, 3'(dw), 3'b000});
          end
        end
      end else if (outcome < int'(done_percent) + 15) begin
        agu_sb_drain_result_wb_i.wait_on.kind = WAIT_RETRY;
      end else if (outcome < int'(done_percent) + 30) begin
        agu_sb_drain_result_wb_i.wait_on = '{
            kind: WAIT_FILL,
            id: WAIT_ID_WIDTH'($urandom_range(0, MSHR_COUNT - 1))
        };
      end else begin
        agu_sb_drain_result_wb_i.wait_on.kind = WAIT_MSHR_FREE;
      end
    end
    result_line = drain_line;
    result_banks = drain_banks;

    // Drain grant
    grant = sb_agu_drain_valid_ag_o && !drain_in_flight && !result_now && chance(grant_percent);
    agu_sb_drain_grant_ag_i = grant;

    // Oldest retired store from the SQ model, or the operation's own entry, which the SQ either
    // presents with a payload that must be dropped or frees by itself
    own_offer = 1'b0;
    if (sq_stores.size() > 0 && chance(70)) begin
      sq_sb_commit_valid_i = 1'b1;
      sq_sb_commit_i = sq_stores[0].commit;
    end else if (sq_stores.size() == 0 && sq_holds_barrier && sq_presents_barrier && chance(
            70
        )) begin
      own_offer = 1'b1;
      sq_sb_commit_valid_i = 1'b1;
      sq_sb_commit_i.dw_addr = {line_pool[0], 3'($urandom)};
      sq_sb_commit_i.byte_mask = 8'($urandom) | 8'h1;
      sq_sb_commit_i.lanes = {$urandom, $urandom};
    end else if (sq_stores.size() == 0 && sq_holds_barrier && !sq_presents_barrier && chance(
            30
        )) begin
      own_free = 1'b1;
    end
    sq_sb_head_i = (sq_stores.size() > 0) ? sq_stores[0].index :
        (sq_holds_barrier ? current.record.sq_index : sq_alloc);

    // Commit the next operation when the generator has one ready
    if (!busy && pending_valid) begin
      top_sb_barrier_valid_i = 1'b1;
      top_sb_barrier_i = pending_op.record;
    end

    // Handshakes with random readiness
    sq_sb_atomic_check_ready_i = chance(ready_percent);
    agu_sb_wb_ready_i = chance(ready_percent);
    tlb_sb_sfence_done_i = (sfence_done_cycle == cycle);

    // Reservation seen by the buffer
    coh_sb_resv_valid_i = resv_valid;
    coh_sb_resv_line_i = resv_line;

    // Lookups, often aimed at the atomic's bytes
    for (int p = 0; p < PIPE_COUNT; p++) begin
      fwd_now[p] = chance(50);
      if (fwd_now[p]) begin
        mem_size_e size;
        logic [PADDR_WIDTH-1:0] addr;
        size = mem_size_e'($urandom_range(0, 3));
        addr = random_addr(size);
        if (busy && chance(50)) begin
          addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH] = current.record.addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH];
        end
        agu_sb_fwd_valid_tag_i[p] = 1'b1;
        agu_sb_fwd_tag_i[p].paddr = addr;
        agu_sb_fwd_tag_i[p].byte_mask = size_byte_mask(size, addr[DW_OFFSET_WIDTH-1:0]);
      end
    end

    #1;

    // Forwarding answers for last cycle's lookups
    for (int p = 0; p < PIPE_COUNT; p++) begin
      if (fwd_pending[p]) begin
        if (fwd_hazard[p]) begin
          if (!sb_agu_fwd_data_o[p].overlap || sb_agu_fwd_data_o[p].hit
              || sb_agu_fwd_data_o[p].wait_on.kind != WAIT_RETRY) begin
            fail($sformatf("pipe %0d load over the atomic's bytes was not held", p));
          end
          n_fwd_hazard++;
          if (p == LOAD_PIPE) n_load_pipe_hazard++;
        end else if (sb_agu_fwd_data_o[p].wait_on.kind == WAIT_RETRY) begin
          fail($sformatf("pipe %0d load held without an atomic over its bytes", p));
        end
      end
      hazard_now[p] = fwd_now[p] && hazard_expected(agu_sb_fwd_tag_i[p]);
    end
    fwd_pending = fwd_now;
    fwd_hazard  = hazard_now;

    // Atomic drain request
    atomic_ask  = sb_agu_drain_valid_ag_o && sb_top_empty_o;
    if (atomic_ask) begin
      if (!busy || !(current.kind inside {KIND_LR, KIND_SC, KIND_AMO})) begin
        fail("drain request from an empty buffer without an atomic");
      end else begin
        if (sq_stores.size() != 0 || sq_holds_barrier) begin
          fail("atomic asks for the line before its own and older SQ entries left");
        end
        if (sb_agu_drain_ag_o.line_addr !== current.record.addr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH]
            || sb_agu_drain_ag_o.banks !== BANK_COUNT'(1) << current.record.addr[5:3]) begin
          fail($sformatf("atomic drain request %h", sb_agu_drain_ag_o));
        end
        if (!sb_agu_drain_urgent_ag_o) fail("atomic drain not urgent");
      end
    end

    // A fence without W before R writes back at once
    if (busy && current.kind == KIND_FENCE && !current.orders
        && cycle == commit_cycle + int'(IDLE_FENCE_LIMIT) - 1 && !sb_agu_wb_valid_o) begin
      fail("a fence without W before R waited");
    end

    // Fence hold for younger loads
    if (busy && cycle > commit_cycle
        && sb_lq_fence_active_o !== (current.orders || current.kind == KIND_SFENCE)) begin
      fail($sformatf("fence active %b", sb_lq_fence_active_o));
    end
    if (!busy && sb_lq_fence_active_o) fail("fence active with no fence");

    // A store buffer entry is written by the drain pipeline beside the pipes
    if (dc_write_q) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (sb_dc_drain_mask_o[b]) begin
          memory_cache[byte_key({sb_agu_drain_ag_o.line_addr, 6'(b)})] = sb_dc_drain_data_o[8*b+:8];
        end
      end
    end

    // Atomic outcome: write the merged bytes into the cache model
    if (done && drain_atomic) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (sb_dc_drain_mask_o[b]) begin
          if (!result_banks[b/DW_BYTES]) begin
            fail($sformatf("drain byte %0d outside the granted banks", b));
          end else begin
            memory_cache[byte_key({result_line, 6'(b)})] = sb_dc_drain_data_o[8*b+:8];
          end
        end
      end
      if (drain_atomic) begin
        performed = 1'b1;
        if (sb_dc_drain_mask_o !== (line_mask_t'(current.written) << (8 * current.record.addr[5:3])))
        begin
          fail($sformatf(
               "atomic wrote mask %h expected %h at dw %0d",
               sb_dc_drain_mask_o,
               current.written,
               current.record.addr[5:3]
               ));
        end
        if (current.kind == KIND_LR && !sb_coh_lr_valid_o) fail("LR did not set the reservation");
        if (current.kind == KIND_SC && !sb_coh_sc_valid_o) fail("SC did not clear the reservation");
      end
    end
    if (sb_coh_lr_valid_o) begin
      lr_pulses++;
      if (sb_coh_lr_line_o !== current.record.addr[PADDR_WIDTH-1:LINE_OFFSET_WIDTH]) begin
        fail("LR reservation line");
      end
      resv_valid = 1'b1;
      resv_line  = sb_coh_lr_line_o;
    end
    if (sb_coh_sc_valid_o) begin
      sc_pulses++;
      resv_valid = 1'b0;
    end

    // Drain pipeline bookkeeping, every start read and written in the next two cycles
    dc_write_q = dc_read_q;
    dc_read_q  = sb_dc_drain_start_valid_o && dc_sb_drain_start_ready_i;

    // Drain pipe bookkeeping
    if (result_now) begin
      drain_in_flight = 1'b0;
    end
    if (grant) begin
      drain_in_flight = 1'b1;
      drain_result_cycle = cycle + PIPE_LATENCY;
      drain_line = sb_agu_drain_ag_o.line_addr;
      drain_banks = sb_agu_drain_ag_o.banks;
      drain_index = sb_agu_drain_ag_o.index;
      drain_atomic = sb_top_empty_o;
    end

    // Store commit
    commit_fire = sq_sb_commit_valid_i && sb_sq_commit_ready_o;
    if (commit_fire && own_offer) begin
      sq_holds_barrier = 1'b0;
      n_own_dropped++;
    end else if (commit_fire) begin
      void'(sq_stores.pop_front());
    end
    if (own_free) sq_holds_barrier = 1'b0;

    // SFENCE.VMA request
    if (sb_tlb_sfence_valid_o) begin
      sfence_requests++;
      if (!busy || current.kind != KIND_SFENCE) begin
        fail("SFENCE.VMA request without one committed");
      end else begin
        if (!cache_matches_program()) fail("SFENCE.VMA sent before older stores drained");
        if (sb_tlb_sfence_o.vaddr_given !== current.record.opcode.fence_pred[0]
            || sb_tlb_sfence_o.asid_given !== current.record.opcode.fence_pred[1]
            || sb_tlb_sfence_o.vpn !== current.record.addr[47:12]
            || sb_tlb_sfence_o.asid !== current.record.data[15:0]) begin
          fail($sformatf("SFENCE.VMA request %h", sb_tlb_sfence_o));
        end
        sfence_done_cycle = cycle + $urandom_range(1, 5);
      end
    end

    // Check handshake
    check_fire = sb_sq_atomic_check_valid_o && sq_sb_atomic_check_ready_i;
    if (sb_sq_atomic_check_valid_o) begin
      if (!busy || !(current.kind inside {KIND_SC, KIND_AMO}) || !performed) begin
        fail("atomic check without a performed SC or AMO");
      end else if (sb_sq_atomic_check_o.sq_index !== current.record.sq_index
          || sb_sq_atomic_check_o.dw_addr !== current.record.addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH]
          || sb_sq_atomic_check_o.byte_mask !== current.written
          || sb_sq_atomic_check_o.mdp_index !== current.record.mdp_index) begin
        fail($sformatf("atomic check %h", sb_sq_atomic_check_o));
      end else begin
        for (int b = 0; b < DW_BYTES; b++) begin
          if (current.written[b]
              && sb_sq_atomic_check_o.lanes[8*b+:8] !== current.lanes[8*b+:8]) begin
            fail($sformatf(
                 "atomic check lanes %h expected %h", sb_sq_atomic_check_o.lanes, current.lanes));
            break;
          end
        end
      end
      if (!sq_sb_atomic_check_ready_i) n_check_stall++;
    end
    if (check_fire) begin
      checked = 1'b1;
      check_cycle = cycle;
    end

    // Writeback
    wb_fire = sb_agu_wb_valid_o && agu_sb_wb_ready_i;
    if (sb_agu_wb_valid_o && !busy) fail("writeback with nothing committed");
    if (wb_fire && busy) begin
      wb_count++;
      if (sb_agu_wb_o.rob_tag !== current.record.rob_tag || sb_agu_wb_o.exception !== 1'b0
          || sb_agu_wb_o.data !== current.result) begin
        fail($sformatf(
             "%s writeback tag %0d data %h expected tag %0d data %h",
             current.kind.name(),
             sb_agu_wb_o.rob_tag,
             sb_agu_wb_o.data,
             current.record.rob_tag,
             current.result
             ));
      end
      if ((current.kind inside {KIND_SC, KIND_AMO}) && (!checked || check_cycle >= cycle)) begin
        fail("atomic wrote back before the cycle after its check");
      end
      if (current.kind inside {KIND_LR, KIND_SC, KIND_AMO} && !performed) begin
        fail("atomic wrote back before it performed");
      end
      if ((current.orders || current.kind != KIND_FENCE) && !cache_matches_program()) begin
        fail($sformatf("%s wrote back before older stores drained", current.kind.name()));
      end
      if (current.kind == KIND_FENCE && !current.orders) n_fence_free++;
      if (current.orders) n_fence_wait++;
      if (current.kind == KIND_SFENCE) n_sfence++;
      if (current.kind == KIND_LR) n_lr++;
      if (current.kind == KIND_AMO) begin
        n_amo[current.record.opcode.amo][current.record.opcode.size]++;
      end
      if (sq_holds_barrier) fail("wrote back while its own SQ entry was still in the SQ");
      busy = 1'b0;
    end

    // Committed operation enters the slot
    if (top_sb_barrier_valid_i) begin
      if (u_dut.barrier_busy) fail("slot busy at commit");
      current = pending_op;
      pending_valid = 1'b0;
      busy = 1'b1;
      commit_cycle = cycle;
      performed = 1'b0;
      checked = 1'b0;
      if (current.kind != KIND_FENCE) begin
        sq_holds_barrier = 1'b1;
        sq_presents_barrier = chance(50);
        sq_alloc = sq_ptr_add(sq_alloc, 1);
      end
      program_write(current);
    end

    if (busy && cycle - commit_cycle > int'(PERFORM_LIMIT)) begin
      fail($sformatf("%s never wrote back", current.kind.name()));
      busy = 1'b0;
    end
  endtask

  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "amo_ops";
    op_count = 400;
    grant_percent = 60;
    done_percent = 70;
    ready_percent = 60;
    lost_percent = 0;
    reset_percent = 0;
    kinds_enabled[KIND_LR] = 1'b0;
    kinds_enabled[KIND_SC] = 1'b0;
    kinds_enabled[KIND_AMO] = 1'b0;
    kinds_enabled[KIND_FENCE] = 1'b0;
    kinds_enabled[KIND_SFENCE] = 1'b0;
    case (test_name)
      "amo_ops": begin
        kinds_enabled[KIND_AMO] = 1'b1;
        op_count = 1200;
      end
      "lr_sc": begin
        kinds_enabled[KIND_LR] = 1'b1;
        kinds_enabled[KIND_SC] = 1'b1;
        lost_percent = 30;
      end
      "fences": begin
        kinds_enabled[KIND_FENCE]  = 1'b1;
        kinds_enabled[KIND_SFENCE] = 1'b1;
      end
      "check_stall": begin
        kinds_enabled[KIND_AMO] = 1'b1;
        kinds_enabled[KIND_SC] = 1'b1;
        kinds_enabled[KIND_LR] = 1'b1;
        ready_percent = 10;
      end
      "mixed_reset": begin
        kinds_enabled[KIND_LR] = 1'b1;
        kinds_enabled[KIND_SC] = 1'b1;
        kinds_enabled[KIND_AMO] = 1'b1;
        kinds_enabled[KIND_FENCE] = 1'b1;
        kinds_enabled[KIND_SFENCE] = 1'b1;
        lost_percent = 20;
        reset_percent = 3;
      end
      "alu_sweep": begin
        op_count = 0;
      end
      default: begin
        $display("TEST sb.%s FAIL unknown test", test_name);
        $finish;
      end
    endcase
  endtask

  function automatic kind_e random_kind();
    kind_e kind;
    do begin
      kind = kind_e'($urandom_range(0, 4));
    end while (!kinds_enabled[kind]);
    return kind;
  endfunction

  function automatic string coverage_gap();
    if (test_name == "alu_sweep") return "";
    if (test_name == "amo_ops") begin
      for (int a = 0; a <= 8; a++) begin
        amo_op_e amo;
        amo = amo_op_e'(a);
        if (n_amo[amo][SIZE_WORD] == 0 || n_amo[amo][SIZE_DOUBLE] == 0) begin
          return $sformatf("no %s of both sizes", amo.name());
        end
      end
    end
    if (test_name == "lr_sc") begin
      if (n_sc_success == 0) return "no SC kept its reservation";
      if (n_sc_fail_lost == 0) return "no SC lost its reservation";
      if (n_sc_fail_other == 0) return "no SC to another line";
      if (lr_pulses != n_lr) return "LR reservation pulses differ from LRs";
    end
    if (test_name == "fences") begin
      if (n_fence_wait == 0 || n_fence_free == 0) return "fence kinds missing";
      if (n_sfence == 0 || sfence_requests != n_sfence) return "SFENCE.VMA requests differ";
    end
    if (test_name == "check_stall" && n_check_stall == 0) return "check never stalled";
    if (test_name == "mixed_reset" && n_resets == 0) return "no reset";
    if (n_fwd_hazard == 0 && test_name != "fences") return "no load held by an atomic";
    if (n_load_pipe_hazard == 0 && test_name != "fences") return "no load pipe load held by an atomic";
    if (n_own_dropped == 0) return "no SQ entry of an operation dropped from the commit port";
    return "";
  endfunction

  // Stepping process, the only caller of step
  bit running;
  int reset_left;

  always @(negedge clk_i) begin
    if (running) begin
      cycle++;
      if (in_reset) begin
        reset_left--;
        if (reset_left == 0) begin
          in_reset = 1'b0;
          rst_ni   = 1'b1;
        end
      end else if (reset_percent != 0 && busy && chance(reset_percent)) begin
        in_reset   = 1'b1;
        reset_left = $urandom_range(1, 3);
        n_resets++;
        enter_reset();
      end
      if (!in_reset) step();
    end
  end

  initial begin
    configure();
    for (int i = 0; i < LINE_POOL_SIZE; i++) begin
      line_pool[i] = line_addr_t'({$urandom, $urandom});
    end
    edge_values = '{
        64'h0,
        64'h1,
        64'hffff_ffff_ffff_ffff,
        64'h0000_0000_7fff_ffff,
        64'h0000_0000_8000_0000,
        64'h0000_0000_ffff_ffff,
        64'h7fff_ffff_ffff_ffff,
        64'h8000_0000_0000_0000,
        64'hffff_ffff_8000_0000,
        64'h8000_0000_7fff_ffff
    };
    errors = 0;
    memory_seed = $urandom;
    mshr_sb_busy_i = '0;
    pending_valid = 1'b0;
    reset_and_start();
    running = 1'b1;

    if (test_name == "alu_sweep") alu_sweep();

    for (int n = 0; n < int'(op_count) && errors <= int'(MAX_ERRORS); n++) begin
      kind_e kind;
      int stores;
      expect_t op;
      kind = random_kind();
      @(posedge clk_i);
      op = make_op(kind);

      // Pair an SC with an LR to its line, or to the other line
      if (kind == KIND_SC && chance(70)) begin
        expect_t lr;
        lr = make_op(KIND_LR);
        lr.record.opcode.size = op.record.opcode.size;
        lr.record.addr = op.record.addr;
        if (chance(25)) lr.record.addr = ADDR_WIDTH'(random_addr(op.record.opcode.size));
        pending_op = finish_op(lr);
        pending_valid = 1'b1;
        wait_slot();
        @(posedge clk_i);
        if (chance(lost_percent)) resv_valid = 1'b0;
        pending_op = finish_op(op);
        if (pending_op.sc_success) n_sc_success++;
        else if (resv_valid) n_sc_fail_other++;
        else n_sc_fail_lost++;
      end

      // Older stores, one of them often over the atomic's own bytes
      if (kind inside {KIND_LR, KIND_SC, KIND_AMO} && chance(60)) begin
        retire_store({op.record.addr[PADDR_WIDTH-1:DW_OFFSET_WIDTH], 3'b000}, SIZE_DOUBLE,
                     pick_value());
      end
      stores = $urandom_range(0, 3);
      for (int s = 0; s < stores; s++) begin
        mem_size_e size;
        size = mem_size_e'($urandom_range(0, 3));
        retire_store(random_addr(size), size, {$urandom, $urandom});
      end
      pending_op = finish_op(op);
      pending_valid = 1'b1;
      wait_slot();
      if (n % 100 == 0) begin
        $display("sb.%s: op %0d cycle %0d errors %0d", test_name, n, cycle, errors);
      end
    end

    // Let the stores behind the last operation drain
    repeat (200) @(posedge clk_i);
    running = 1'b0;
    if (sq_stores.size() != 0 || !sb_top_empty_o) fail("stores left at the end");
    if (!cache_matches_program()) fail("cache differs from program order at the end");
    if (test_name == "amo_ops" && (lr_pulses != 0 || sc_pulses != 0)) begin
      fail("reservation pulses without LR or SC");
    end

    report_result({"sb.", test_name}, errors, coverage_gap());
    $finish;
  end

  // Compare the ALU with the reference on every pair of edge values, then on random pairs
  task automatic alu_sweep();
    int vectors;
    vectors = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int a = 0; a <= 8; a++) begin
        for (int size = 0; size < 2; size++) begin
          for (int high = 0; high < 2; high++) begin
            for (int k = 0; k < EDGE_COUNT * EDGE_COUNT + 400; k++) begin
              longint unsigned old_value;
              longint unsigned expected;
              data_t old_dw;
              data_t operand;
              if (k < EDGE_COUNT * EDGE_COUNT) begin
                old_dw  = edge_values[k/EDGE_COUNT];
                operand = edge_values[k%EDGE_COUNT];
              end else begin
                old_dw  = {$urandom, $urandom};
                operand = {$urandom, $urandom};
              end
              if (size == 0 && high == 1) old_dw = {old_dw[31:0], 32'($urandom)};
              sweep_op = (pass == 0) ? MEM_AMO : MEM_SC;
              sweep_amo = amo_op_e'(a);
              sweep_size = (size == 0) ? SIZE_WORD : SIZE_DOUBLE;
              sweep_high = 1'(high) && (size == 0);
              sweep_old = old_dw;
              sweep_operand = operand;
              #1;
              if (size == 0) begin
                old_value = sweep_high ? {32'd0, old_dw[63:32]} : {32'd0, old_dw[31:0]};
                expected = (pass == 0) ?
                    reference_amo(amo_op_e'(a), 1'b1, old_value, operand) : {32'd0, operand[31:0]};
                if (sweep_lanes[(sweep_high ? 32 : 0)+:32] !== expected[31:0]
                    || sweep_value !== longint'(int'(old_value[31:0]))) begin
                  fail($sformatf(
                       "%s.W old %h operand %h high %0d gave %h/%h expected %h",
                       sweep_amo.name(),
                       old_dw,
                       operand,
                       high,
                       sweep_lanes,
                       sweep_value,
                       expected
                       ));
                end
              end else begin
                expected = (pass == 0) ? reference_amo(amo_op_e'(a), 1'b0, old_dw, operand) :
                    operand;
                if (sweep_lanes !== expected || sweep_value !== old_dw) begin
                  fail($sformatf(
                       "%s.D old %h operand %h gave %h expected %h",
                       sweep_amo.name(),
                       old_dw,
                       operand,
                       sweep_lanes,
                       expected
                       ));
                end
              end
              vectors++;
            end
          end
        end
      end
    end
    $display("sb.%s: %0d vectors compared, errors %0d", test_name, vectors, errors);
    if (vectors == 0) fail("no vector");
  endtask

  // Wait until the committed operation has written back
  task automatic wait_slot();
    int limit;
    limit = 0;
    while ((pending_valid || busy) && limit < int'(PERFORM_LIMIT) * 2) begin
      @(posedge clk_i);
      limit++;
    end
    if (pending_valid || busy) begin
      fail("operation never finished");
      pending_valid = 1'b0;
      busy = 1'b0;
    end
  endtask

endmodule
