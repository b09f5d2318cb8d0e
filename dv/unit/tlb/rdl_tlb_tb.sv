// DTLB and PMP testbench

module rdl_tlb_tb;
  import rdl_pkg::*;
  import rdl_tlb_pkg::*;

  localparam int unsigned WAIT_LIMIT = 3000;
  localparam int unsigned MAX_LEAVES = 48;
  localparam int unsigned KEY_LIMIT = TLB_ENTRIES;

  typedef logic [VPN_WIDTH-1:0] vpn_t;

  // Page-table leaf as the walker sees it
  typedef struct {
    int level;
    logic [63:0] pte;
    logic page_fault;
    logic access_fault;
  } leaf_t;

  // Expected outcome of one access
  typedef struct {
    logic translate;
    logic page_fault;
    logic access_fault;
    logic width_fault;
    logic paddr_known;
    paddr_t paddr;
    logic [71:0] key;
  } outcome_t;

  typedef struct {
    logic valid;
    addr_t vaddr;
    logic store;
    logic physical;
    int parked_cycle;
  } access_t;

  typedef enum int {
    KEY_MUST_HIT,
    KEY_MUST_MISS
  } key_state_e;

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #5 clk_i = ~clk_i;

  // Stimulus and outputs
  xlate_ctx_t ctx;
  logic [PIPE_COUNT-1:0] lookup_valid;
  addr_t [PIPE_COUNT-1:0] lookup_addr;
  logic [PIPE_COUNT-1:0] lookup_store;
  logic [PIPE_COUNT-1:0] lookup_physical;
  paddr_t [PIPE_COUNT-1:0] tlb_paddr;
  logic [PIPE_COUNT-1:0] tlb_fault;
  logic [PIPE_COUNT-1:0] tlb_miss;
  logic [PIPE_COUNT-1:0] tlb_pmp_fault;
  pmp_cfg_t [PMP_ENTRIES-1:0] pmp_cfg;
  pmp_addr_t [PMP_ENTRIES-1:0] pmp_addr;
  logic walk_req_valid;
  walk_req_t walk_req;
  logic walk_req_ready;
  logic walk_resp_valid;
  walk_resp_t walk_resp;
  logic walk_busy;
  logic sfence_valid;
  sfence_req_t sfence;
  logic sfence_done;
  logic csr_valid;
  csr_req_t csr_req;
  logic csr_resp_valid;
  csr_resp_t csr_resp;
  mdp_mode_e csr_mdp_mode;
  logic [15:0] csr_mdp_window;
  logic [15:0] csr_mdp_threshold;
  logic csr_mdp_clear;
  logic csr_load_pipe_enable;

  rdl_tlb u_dut (
      .clk_i,
      .rst_ni,
      .top_tlb_xlate_ctx_i(ctx),
      .agu_tlb_lookup_valid_ag_i(lookup_valid),
      .agu_tlb_lookup_addr_ag_i(lookup_addr),
      .agu_tlb_lookup_store_ag_i(lookup_store),
      .agu_tlb_lookup_physical_ag_i(lookup_physical),
      .tlb_agu_paddr_tag_o(tlb_paddr),
      .tlb_agu_fault_tag_o(tlb_fault),
      .tlb_agu_miss_tag_o(tlb_miss),
      .tlb_agu_pmp_fault_data_o(tlb_pmp_fault),
      .csr_tlb_pmp_cfg_i(pmp_cfg),
      .csr_tlb_pmp_addr_i(pmp_addr),
      .tlb_top_walk_req_valid_o(walk_req_valid),
      .tlb_top_walk_req_o(walk_req),
      .top_tlb_walk_req_ready_i(walk_req_ready),
      .top_tlb_walk_resp_valid_i(walk_resp_valid),
      .top_tlb_walk_resp_i(walk_resp),
      .tlb_lq_walk_busy_o(walk_busy),
      .sb_tlb_sfence_valid_i(sfence_valid),
      .sb_tlb_sfence_i(sfence),
      .tlb_sb_sfence_done_o(sfence_done)
  );

  rdl_top_csr u_csr (
      .clk_i,
      .rst_ni,
      .core_csr_valid_i(csr_valid),
      .core_csr_i(csr_req),
      .csr_core_valid_o(csr_resp_valid),
      .csr_core_o(csr_resp),
      .csr_mdp_mode_o(csr_mdp_mode),
      .csr_mdp_window_o(csr_mdp_window),
      .csr_mdp_threshold_o(csr_mdp_threshold),
      .csr_mdp_clear_o(csr_mdp_clear),
      .mdp_csr_busy_i(1'b0),
      .csr_top_load_pipe_enable_o(csr_load_pipe_enable),
      .csr_tlb_pmp_cfg_o(pmp_cfg),
      .csr_tlb_pmp_addr_o(pmp_addr)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------------------------

  leaf_t leaves[logic [37:0]];
  key_state_e key_state[logic [71:0]];
  logic [7:0] model_cfg[PMP_ENTRIES];
  logic [37:0] model_addr[PMP_ENTRIES];
  logic sv48;

  // Pipe contents as the testbench issued them
  access_t tag_access[PIPE_COUNT];
  access_t data_access[PIPE_COUNT];
  logic data_expect_fault[PIPE_COUNT];
  logic data_checked[PIPE_COUNT];
  access_t parked[$];

  // Walker model
  logic walk_pending;
  int walk_delay;
  vpn_t walk_vpn;
  logic walk_discard;
  int ready_percent;
  int delay_max;

  // Results
  logic trace;
  int cycle;
  int errors;
  string first_error;
  int count_lookups;
  int count_physical;
  int count_hits;
  int count_misses;
  int count_walks;
  int count_page_faults;
  int count_access_faults;
  int count_pmp_faults;
  int count_sfences;
  int count_stall_cycles;
  int count_multi_miss;
  int count_three_miss;
  int count_miss_in_flight;
  int count_walk_picks;

  // Walk that the lowest missing pipe must send, from the TAG check of the last cycle
  logic walk_expect;
  vpn_t walk_expect_vpn;

  function automatic void note_error(string text);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cycle, text);
    if (errors < 8) $display("tlb: error at cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Page tables
  // ---------------------------------------------------------------------------------------------

  function automatic vpn_t level_mask(int level);
    return vpn_t'({VPN_WIDTH{1'b1}} << (VPN_PART_WIDTH * level));
  endfunction

  function automatic logic find_leaf(vpn_t vpn, output leaf_t leaf);
    for (int level = 0; level < (sv48 ? 4 : 3); level++) begin
      logic [37:0] index;
      index = {2'(level), vpn & level_mask(level)};
      if (leaves.exists(index)) begin
        leaf = leaves[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Make a VPN canonical for the current mode
  function automatic vpn_t canonical_vpn(vpn_t vpn);
    if (sv48) return vpn;
    return {{(VPN_WIDTH - 27) {vpn[26]}}, vpn[26:0]};
  endfunction

  function automatic logic leaf_overlaps(vpn_t base, int level);
    foreach (leaves[index]) begin
      int   other_level;
      int   larger;
      vpn_t other_base;
      other_level = int'(index[37:36]);
      other_base = index[35:0];
      larger = (other_level > level) ? other_level : level;
      if (((other_base ^ base) & level_mask(larger)) == '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [63:0] random_pte(int level);
    logic [63:0] pte;
    logic [43:0] ppn;
    logic [ 2:0] rwx;
    case ($urandom_range(
        0, 4
    ))
      0: rwx = 3'b001;
      1: rwx = 3'b011;
      2: rwx = 3'b100;
      3: rwx = 3'b101;
      default: rwx = 3'b111;
    endcase
    ppn = {16'd0, 28'($urandom)};
    if ($urandom_range(0, 19) == 0) ppn[28+$urandom_range(0, 15)] = 1'b1;
    ppn &= {44{1'b1}} << (VPN_PART_WIDTH * level);
    pte = '0;
    pte[53:10] = ppn;
    pte[PTE_R] = rwx[0];
    pte[PTE_W] = rwx[1];
    pte[PTE_X] = rwx[2];
    pte[0] = 1'b1;
    pte[PTE_U] = 1'($urandom);
    pte[PTE_G] = ($urandom_range(0, 3) == 0);
    pte[PTE_A] = ($urandom_range(0, 9) != 0);
    pte[PTE_D] = ($urandom_range(0, 3) != 0);
    return pte;
  endfunction

  function automatic void add_leaf(vpn_t base, int level, logic [63:0] pte, logic page_fault,
                                   logic access_fault);
    leaf_t leaf;
    leaf.level = level;
    leaf.pte = pte;
    leaf.page_fault = page_fault;
    leaf.access_fault = access_fault;
    leaves[{2'(level), base}] = leaf;
  endfunction

  // Fill the table with non-overlapping leaves of every size and some walker faults
  function automatic void build_table(int count);
    leaves.delete();
    for (int made = 0; made < count;) begin
      int   level;
      int   pick;
      vpn_t base;
      pick  = $urandom_range(0, 99);
      level = (pick < 45) ? 0 : (pick < 70) ? 1 : (pick < 90) ? 2 : (sv48 ? 3 : 2);
      base  = canonical_vpn(vpn_t'({$urandom, $urandom})) & level_mask(level);
      // Keep pages near each other so 1 GB and 512 GB regions collide with smaller ones
      if (!leaf_overlaps(base, level)) begin
        case ($urandom_range(
            0, 9
        ))
          0: add_leaf(base & level_mask(0), 0, '0, 1'b1, 1'b0);
          1: add_leaf(base & level_mask(0), 0, '0, 1'b0, 1'b1);
          default: add_leaf(base, level, random_pte(level), 1'b0, 1'b0);
        endcase
        made++;
      end
    end
  endfunction

  // Pick a VA on a leaf, or on an unmapped page now and then
  function automatic addr_t random_vaddr();
    int pick;
    int index_pick;
    vpn_t vpn;
    logic [11:0] offset;
    pick   = $urandom_range(0, 99);
    offset = 12'($urandom) & 12'hFF8;
    if ((pick < 8) || (leaves.size() == 0)) begin
      vpn = canonical_vpn(vpn_t'({$urandom, $urandom}) & 36'h0_0000_00FF);
    end else begin
      logic [37:0] chosen;
      index_pick = $urandom_range(0, leaves.size() - 1);
      foreach (leaves[index]) begin
        if (index_pick == 0) chosen = index;
        index_pick--;
      end
      vpn = chosen[35:0] | (vpn_t'({$urandom, $urandom}) & ~level_mask(int'(chosen[37:36])));
    end
    return {vpn, offset};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference outcome
  // ---------------------------------------------------------------------------------------------

  function automatic logic pmp_denies(logic [PADDR_WIDTH-1:0] paddr, logic store, priv_e priv);
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      logic [1:0] mode;
      logic match;
      logic [63:0] low;
      logic [63:0] high;
      logic [63:0] size;
      int ones;
      mode  = model_cfg[entry][4:3];
      match = 1'b0;
      if (mode == 2'd1) begin
        low   = (entry == 0) ? 64'd0 : {24'd0, model_addr[entry-1] & ~38'd1, 2'b00};
        high  = {24'd0, model_addr[entry] & ~38'd1, 2'b00};
        match = ({24'd0, paddr} >= low) && ({24'd0, paddr} < high);
      end else if (mode == 2'd3) begin
        ones = 0;
        while ((ones < 38) && model_addr[entry][ones]) ones++;
        size  = 64'd8 << ones;
        low   = {24'd0, model_addr[entry], 2'b00} & ~(size - 1);
        match = (({24'd0, paddr} & ~(size - 1)) == low);
      end
      if (match) begin
        if ((priv == PRIV_MACHINE) && !model_cfg[entry][7]) return 1'b0;
        return store ? !(model_cfg[entry][0] && model_cfg[entry][1]) : !model_cfg[entry][0];
      end
    end
    return priv != PRIV_MACHINE;
  endfunction

  function automatic outcome_t expect_access(addr_t vaddr, logic store);
    outcome_t result;
    leaf_t leaf;
    vpn_t vpn;
    logic found;
    logic [63:0] pte;
    logic [63:0] full_paddr;
    logic [63:0] offset_mask;

    result = '{default: '0};
    result.translate = (ctx.priv != PRIV_MACHINE) && (ctx.mode != SATP_BARE);
    vpn = vaddr[ADDR_WIDTH-1:PAGE_OFFSET_WIDTH];
    result.key = {1'b0, ctx.asid, 2'(PAGE_4K), vpn, 17'd0};

    if (!result.translate) begin
      result.paddr = vaddr[PADDR_WIDTH-1:0];
      result.paddr_known = 1'b1;
      result.access_fault = pmp_denies(result.paddr, store, ctx.priv);
      return result;
    end

    found = find_leaf(vpn, leaf);
    pte   = leaf.pte;
    if (!found || leaf.page_fault || (!leaf.access_fault && !pte[PTE_A])) begin
      result.page_fault = 1'b1;
      return result;
    end
    if (leaf.access_fault) begin
      result.access_fault = 1'b1;
      return result;
    end

    // Key of the entry the leaf makes
    begin
      int size;
      size = (leaf.level == 3) ? 2 : leaf.level;
      result.key = {
        pte[PTE_G], pte[PTE_G] ? 16'd0 : ctx.asid, 2'(size), vpn & level_mask(size), 17'd0
      };
    end

    // Check privilege and permission
    if (pte[PTE_U] ? ((ctx.priv == PRIV_SUPERVISOR) && !ctx.sum) : (ctx.priv == PRIV_USER)) begin
      result.page_fault = 1'b1;
    end
    if (!store && !(pte[PTE_R] || (ctx.mxr && pte[PTE_X]))) result.page_fault = 1'b1;
    if (store && (!(pte[PTE_R] && pte[PTE_W]) || !pte[PTE_D])) result.page_fault = 1'b1;
    if (result.page_fault) return result;

    offset_mask  = (64'd1 << (PAGE_OFFSET_WIDTH + VPN_PART_WIDTH * leaf.level)) - 1;
    full_paddr   = ({20'd0, pte[53:10]} << PAGE_OFFSET_WIDTH) | ({16'd0, vaddr} & offset_mask);
    result.paddr = full_paddr[PADDR_WIDTH-1:0];
    if (full_paddr[63:PADDR_WIDTH] != '0) begin
      result.width_fault  = 1'b1;
      result.access_fault = 1'b1;
      return result;
    end
    result.paddr_known  = 1'b1;
    result.access_fault = pmp_denies(result.paddr, store, ctx.priv);
    return result;
  endfunction

  // Entries that an SFENCE.VMA removes
  function automatic logic sfence_removes(logic [71:0] key, sfence_req_t request);
    logic is_global;
    logic [15:0] asid;
    int size;
    vpn_t base;
    is_global = key[71];
    asid = key[70:55];
    size = int'(key[54:53]);
    base = key[52:17];
    if (request.vaddr_given && (((request.vpn & level_mask(size)) ^ base) != '0)) return 1'b0;
    if (request.asid_given && (is_global || (asid != request.asid))) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int count_must_hit();
    int count;
    count = 0;
    foreach (key_state[key]) if (key_state[key] == KEY_MUST_HIT) count++;
    return count;
  endfunction

  // Record a fill, forgetting every cached key when the DTLB must evict one
  function automatic void note_fill(vpn_t vpn);
    outcome_t result;
    result = expect_access({vpn, 12'd0}, 1'b0);
    if (!key_state.exists(result.key) || (key_state[result.key] != KEY_MUST_HIT)) begin
      if (count_must_hit() >= KEY_LIMIT) begin
        logic [71:0] held[$];
        foreach (key_state[key]) if (key_state[key] == KEY_MUST_HIT) held.push_back(key);
        foreach (held[index]) key_state.delete(held[index]);
      end
    end
    key_state[result.key] = KEY_MUST_HIT;
  endfunction

  function automatic walk_resp_t walker_answer(vpn_t vpn);
    walk_resp_t answer;
    leaf_t leaf;
    answer = '0;
    if (!find_leaf(canonical_vpn(vpn), leaf) || leaf.page_fault) begin
      answer.page_fault = 1'b1;
      answer.pte = 64'($urandom);
    end else if (leaf.access_fault) begin
      answer.access_fault = 1'b1;
      answer.pte = 64'($urandom);
    end else begin
      answer.pte   = leaf.pte;
      answer.level = 2'(leaf.level);
    end
    return answer;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cycle control
  // ---------------------------------------------------------------------------------------------

  logic tag_miss_seen;
  logic [PIPE_COUNT-1:0] data_check_q;
  logic [PIPE_COUNT-1:0] data_expect_q;

  task automatic clear_stimulus();
    lookup_valid = '0;
    lookup_addr = '0;
    lookup_store = '0;
    lookup_physical = '0;
    sfence_valid = 1'b0;
    sfence = '0;
    csr_valid = 1'b0;
    csr_req = '0;
  endtask

  task automatic check_tag_stage();
    int missing;
    missing = 0;
    walk_expect = 1'b0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      outcome_t result;
      access_t  access;
      data_checked[pipe] = 1'b0;
      access = tag_access[pipe];
      if (!access.valid) continue;
      count_lookups++;

      // A replay that holds its PA passes through, without a walk or a PMP check
      if (access.physical) begin
        count_physical++;
        if (tlb_miss[pipe] || tlb_fault[pipe]) note_error("miss or fault on a physical lookup");
        if (tlb_paddr[pipe] !== access.vaddr[PADDR_WIDTH-1:0]) begin
          note_error($sformatf("pipe %0d physical paddr %h, expected %h", pipe, tlb_paddr[pipe],
                               access.vaddr[PADDR_WIDTH-1:0]));
        end
        data_expect_fault[pipe] = 1'b0;
        data_checked[pipe] = 1'b1;
        continue;
      end
      result = expect_access(access.vaddr, access.store);

      if (!result.translate) begin
        if (tlb_miss[pipe] || tlb_fault[pipe]) note_error("miss or fault without translation");
        if (tlb_paddr[pipe] !== result.paddr) begin
          note_error($sformatf("pipe %0d paddr %h, expected %h", pipe, tlb_paddr[pipe], result.paddr
                     ));
        end
        data_expect_fault[pipe] = result.access_fault;
        data_checked[pipe] = 1'b1;
        continue;
      end

      if (trace) begin
        $display("tlb: cycle %0d pipe %0d VA %h store %0d miss %0d fault %0d paddr %h busy %0d",
                 cycle, pipe, access.vaddr, access.store, tlb_miss[pipe], tlb_fault[pipe],
                 tlb_paddr[pipe], walk_busy);
      end
      if (tlb_miss[pipe]) begin
        count_misses++;
        tag_miss_seen = 1'b1;
        if (walk_busy) count_miss_in_flight++;
        if (!walk_busy && !walk_expect) begin
          walk_expect = 1'b1;
          walk_expect_vpn = access.vaddr[ADDR_WIDTH-1:PAGE_OFFSET_WIDTH];
        end
        missing++;
        if (missing == 2) count_multi_miss++;
        if (missing == 3) count_three_miss++;
        if (key_state.exists(result.key) && (key_state[result.key] == KEY_MUST_HIT)) begin
          note_error($sformatf("pipe %0d missed VA %h whose entry must be held", pipe, access.vaddr
                     ));
        end
        access.parked_cycle = cycle;
        parked.push_back(access);
        continue;
      end

      count_hits++;
      if (key_state.exists(result.key) && (key_state[result.key] == KEY_MUST_MISS)) begin
        note_error($sformatf("pipe %0d hit VA %h after its entry was removed", pipe, access.vaddr));
      end
      if (tlb_fault[pipe] !== result.page_fault) begin
        note_error($sformatf(
                   "pipe %0d VA %h store %0d page fault %0d, expected %0d",
                   pipe,
                   access.vaddr,
                   access.store,
                   tlb_fault[pipe],
                   result.page_fault
                   ));
      end
      if (result.page_fault) begin
        count_page_faults++;
        continue;
      end
      if (result.paddr_known && (tlb_paddr[pipe] !== result.paddr)) begin
        note_error($sformatf(
                   "pipe %0d VA %h paddr %h, expected %h",
                   pipe,
                   access.vaddr,
                   tlb_paddr[pipe],
                   result.paddr
                   ));
      end
      data_expect_fault[pipe] = result.access_fault;
      data_checked[pipe] = 1'b1;
    end
  endtask

  task automatic check_data_stage(logic [PIPE_COUNT-1:0] checked, logic [PIPE_COUNT-1:0] expected);
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (!checked[pipe]) continue;
      if (tlb_pmp_fault[pipe] !== expected[pipe]) begin
        note_error($sformatf(
                   "pipe %0d VA %h access fault %0d, expected %0d",
                   pipe,
                   data_access[pipe].vaddr,
                   tlb_pmp_fault[pipe],
                   expected[pipe]
                   ));
      end
      if (expected[pipe]) count_access_faults++;
    end
  endtask

  // One clock: drive the walker, check both stages, capture requests, advance the pipes
  task automatic step();
    logic response;
    vpn_t response_vpn;
    logic response_dropped;

    // Drive the walker for this cycle
    walk_req_ready = ($urandom_range(0, 99) < ready_percent);
    walk_resp_valid = 1'b0;
    walk_resp = walk_resp_t'($bits(walk_resp_t)'({$urandom, $urandom, $urandom}));
    response = 1'b0;
    if (walk_pending) begin
      if (walk_delay == 0) begin
        walk_resp_valid = 1'b1;
        walk_resp = walker_answer(walk_vpn);
        response = 1'b1;
        response_vpn = walk_vpn;
        response_dropped = walk_discard || sfence_valid;
        walk_pending = 1'b0;
      end else begin
        walk_delay--;
      end
    end
    #1;

    // Check that the walk started last cycle names the lowest missing pipe
    if (walk_expect) begin
      if (!walk_req_valid || walk_req.vpn !== walk_expect_vpn) begin
        note_error($sformatf("walk request %0d VPN %h, expected VPN %h of the lowest missing pipe",
                             walk_req_valid, walk_req.vpn, walk_expect_vpn));
      end
      count_walk_picks++;
    end

    // Check outputs
    tag_miss_seen = 1'b0;
    check_data_stage(data_check_q, data_expect_q);
    check_tag_stage();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      data_check_q[pipe]  = data_checked[pipe];
      data_expect_q[pipe] = data_expect_fault[pipe];
    end

    // Apply this cycle's fill and removal to the key model
    if (sfence_valid) begin
      foreach (key_state[key]) begin
        if (sfence_removes(key, sfence)) key_state[key] = KEY_MUST_MISS;
      end
      // A miss in this cycle starts a walk that the SFENCE.VMA overtakes as well
      if (walk_busy || walk_pending || tag_miss_seen) walk_discard = 1'b1;
      count_sfences++;
    end
    if (response) begin
      if (!response_dropped) note_fill(response_vpn);
      walk_discard = 1'b0;
    end

    // Capture a walk request
    if (walk_req_valid && !walk_req_ready) count_stall_cycles++;
    if (walk_req_valid && walk_req_ready) begin
      if (walk_pending) note_error("second walk request while one is outstanding");
      walk_pending = 1'b1;
      walk_vpn = walk_req.vpn;
      walk_delay = $urandom_range(0, delay_max);
      count_walks++;
    end

    // Release parked accesses while no walk is busy
    if (!walk_busy) begin
      foreach (parked[index]) begin
        if (parked[index].parked_cycle + 2 <= cycle) parked[index].valid = 1'b1;
      end
    end
    foreach (parked[index]) begin
      if (cycle - parked[index].parked_cycle > WAIT_LIMIT) begin
        note_error($sformatf("VA %h waited %0d cycles for its walk", parked[index].vaddr, WAIT_LIMIT
                   ));
        parked.delete(index);
        break;
      end
    end

    @(posedge clk_i);
    #1;
    cycle++;

    // Advance the pipes
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      data_access[pipe] = tag_access[pipe];
      tag_access[pipe] = '{
          valid: lookup_valid[pipe],
          vaddr: lookup_addr[pipe],
          store: lookup_store[pipe],
          physical: lookup_physical[pipe],
          parked_cycle: 0
      };
    end
    clear_stimulus();
  endtask

  // Present lookups, replaying released parked accesses first
  // The load pipe never looks up a store
  task automatic drive_lookups(int fresh_percent);
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      foreach (parked[index]) begin
        if (parked[index].valid && (pipe < ADDR_PIPE_COUNT || !parked[index].store)) begin
          lookup_valid[pipe] = 1'b1;
          lookup_addr[pipe]  = parked[index].vaddr;
          lookup_store[pipe] = parked[index].store;
          parked.delete(index);
          break;
        end
      end
    end
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (lookup_valid[pipe]) continue;
      if ($urandom_range(0, 99) < fresh_percent) begin
        lookup_valid[pipe] = 1'b1;
        lookup_addr[pipe]  = random_vaddr();
        lookup_store[pipe] = (pipe < ADDR_PIPE_COUNT) && 1'($urandom);
        lookup_physical[pipe] = $urandom_range(0, 99) < 10;
        if (lookup_physical[pipe]) begin
          lookup_addr[pipe] = addr_t'(random_vaddr()) & addr_t'({PADDR_WIDTH{1'b1}});
        end
      end
    end
  endtask

  // Present one access in the first pipe that replays leave free
  task automatic issue(addr_t vaddr, logic store);
    logic placed;
    placed = 1'b0;
    while (!placed) begin
      drive_lookups(0);
      for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
        if (!placed && !lookup_valid[pipe] && (pipe < ADDR_PIPE_COUNT || !store)) begin
          lookup_valid[pipe] = 1'b1;
          lookup_addr[pipe] = vaddr;
          lookup_store[pipe] = store;
          placed = 1'b1;
        end
      end
      step();
    end
  endtask

  function automatic logic tag_busy();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (tag_access[pipe].valid) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Run until every parked access has been served and no walk is busy
  task automatic drain();
    int limit;
    limit = 0;
    while (((parked.size() != 0) || walk_busy || walk_pending || tag_busy())
           && (limit < 4 * WAIT_LIMIT)) begin
      drive_lookups(0);
      step();
      limit++;
    end
    repeat (3) step();
    if (parked.size() != 0) note_error("parked accesses never served");
  endtask

  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    clear_stimulus();
    walk_pending = 1'b0;
    walk_discard = 1'b0;
    walk_expect = 1'b0;
    walk_req_ready = 1'b0;
    walk_resp_valid = 1'b0;
    parked.delete();
    key_state.delete();
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      tag_access[pipe].valid  = 1'b0;
      data_access[pipe].valid = 1'b0;
    end
    data_check_q = '0;
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      model_cfg[entry]  = '0;
      model_addr[entry] = '0;
    end
    repeat (cycles) begin
      #1;
      if (walk_req_valid || walk_busy || sfence_done) note_error("output valid during reset");
      @(posedge clk_i);
      #1;
      cycle++;
    end
    rst_ni = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // CSR access
  // ---------------------------------------------------------------------------------------------

  function automatic logic [7:0] legal_cfg(logic [7:0] value);
    logic [7:0] result;
    result = value & 8'h9F;
    if (result[4:3] == 2'd2) result[4:3] = 2'd0;
    if (result[1] && !result[0]) result[1] = 1'b0;
    return result;
  endfunction

  function automatic logic addr_locked(int entry);
    if (model_cfg[entry][7]) return 1'b1;
    if ((entry + 1 < PMP_ENTRIES) && model_cfg[entry+1][7] && (model_cfg[entry+1][4:3] == 2'd1)) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic data_t expected_csr(logic [11:0] addr);
    data_t value;
    value = '0;
    if ((addr == CSR_PMPCFG0) || (addr == CSR_PMPCFG2)) begin
      for (int slot = 0; slot < 8; slot++) begin
        value[slot*8+:8] = model_cfg[(addr==CSR_PMPCFG2?8 : 0)+slot];
      end
    end else begin
      int entry;
      entry = int'(addr[3:0]);
      value = {26'd0, model_addr[entry]};
      if (model_cfg[entry][4:3] != 2'd3) value[0] = 1'b0;
    end
    return value;
  endfunction

  // One CSR access, checked against the register model
  task automatic csr_access(logic write, logic [11:0] addr, data_t wdata);
    data_t expected;
    expected  = expected_csr(addr);
    csr_valid = 1'b1;
    csr_req   = '{write: write, addr: addr, wdata: wdata};
    step();
    #1;
    if (!csr_resp_valid || csr_resp.error) begin
      note_error($sformatf("CSR %h gave no response or an error", addr));
    end else if (csr_resp.rdata !== expected) begin
      note_error($sformatf("CSR %h read %h, expected %h", addr, csr_resp.rdata, expected));
    end
    if (write) begin
      if ((addr == CSR_PMPCFG0) || (addr == CSR_PMPCFG2)) begin
        for (int slot = 0; slot < 8; slot++) begin
          int entry;
          entry = (addr == CSR_PMPCFG2 ? 8 : 0) + slot;
          if (!model_cfg[entry][7]) model_cfg[entry] = legal_cfg(wdata[slot*8+:8]);
        end
      end else begin
        int entry;
        entry = int'(addr[3:0]);
        if (!addr_locked(entry)) model_addr[entry] = wdata[37:0];
      end
    end
  endtask

  task automatic check_pmp_readback();
    csr_access(1'b0, CSR_PMPCFG0, '0);
    csr_access(1'b0, CSR_PMPCFG2, '0);
    for (int entry = 0; entry < PMP_ENTRIES; entry++) begin
      csr_access(1'b0, CSR_PMPADDR0 + 12'(entry), '0);
    end
  endtask

  // Open all memory to every mode through entry 15, below any other entry
  task automatic open_pmp();
    csr_access(1'b1, CSR_PMPADDR0 + 12'd15, 64'h3F_FFFF_FFFF);
    csr_access(1'b1, CSR_PMPCFG2, {8'h1F, 56'd0});
  endtask

  // Program a random PMP map near the pages in use, locks included
  task automatic random_pmp(int writes);
    for (int count = 0; count < writes; count++) begin
      int entry;
      entry = $urandom_range(0, PMP_ENTRIES - 1);
      if ($urandom_range(0, 2) == 0) begin
        data_t value;
        for (int slot = 0; slot < 8; slot++) begin
          logic [7:0] cfg;
          cfg = 8'($urandom);
          if ($urandom_range(0, 5) != 0) cfg[7] = 1'b0;
          value[slot*8+:8] = cfg;
        end
        csr_access(1'b1, ($urandom_range(0, 1) == 0) ? CSR_PMPCFG0 : CSR_PMPCFG2, value);
      end else begin
        logic [37:0] value;
        value = {18'd0, 20'($urandom)};
        if ($urandom_range(0, 3) == 0) value = 38'($urandom) | (38'(1) << $urandom_range(0, 37));
        if ($urandom_range(0, 3) == 0) value = (value | 38'hFF) ^ 38'(1 << $urandom_range(0, 8));
        csr_access(1'b1, CSR_PMPADDR0 + 12'(entry), {26'($urandom), value});
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------------------------

  task automatic start_case(string name);
    errors = 0;
    first_error = "";
    cycle = 0;
    count_lookups = 0;
    count_physical = 0;
    count_hits = 0;
    count_misses = 0;
    count_walks = 0;
    count_page_faults = 0;
    count_access_faults = 0;
    count_pmp_faults = 0;
    count_sfences = 0;
    count_stall_cycles = 0;
    ready_percent = 70;
    delay_max = 6;
    sv48 = 1'b0;
    ctx = '{priv: PRIV_MACHINE, mode: SATP_BARE, asid: '0, sum: 1'b0, mxr: 1'b0};
    $display("tlb.%s: start", name);
    apply_reset(3);
  endtask

  task automatic require(string what, int count);
    if (count == 0) note_error($sformatf("never reached: %s", what));
  endtask

  task automatic end_case(string name);
    drain();
    $display(
        "tlb.%s: %0d lookups (%0d physical), %0d hits, %0d misses, %0d walks, %0d page faults, %0d access faults, %0d SFENCE.VMA, %0d stalled request cycles",
        name, count_lookups, count_physical, count_hits, count_misses, count_walks, count_page_faults,
        count_access_faults, count_sfences, count_stall_cycles);
    if (errors == 0) begin
      $display("TEST tlb.%s PASS", name);
    end else begin
      $display("TEST tlb.%s FAIL %0d mismatches, first at %s", name, errors, first_error);
    end
  endtask

  task automatic set_context(satp_mode_e mode, priv_e priv, logic [15:0] asid, logic sum,
                             logic mxr);
    drain();
    ctx  = '{priv: priv, mode: mode, asid: asid, sum: sum, mxr: mxr};
    sv48 = (mode == SATP_SV48);
  endtask

  task automatic sfence_all();
    drain();
    sfence_valid = 1'b1;
    sfence = '{vaddr_given: 1'b0, asid_given: 1'b0, vpn: '0, asid: '0};
    step();
    #1;
    if (!sfence_done) note_error("SFENCE.VMA done missing");
  endtask

  // Random lookups with every page size, misses, walker faults and PMP, in segments
  task automatic case_random(string name, int segments);
    start_case(name);
    open_pmp();
    for (int segment = 0; segment < segments; segment++) begin
      satp_mode_e mode;
      priv_e priv;
      mode = ($urandom_range(0, 1) == 1) ? SATP_SV48 : SATP_SV39;
      priv = ($urandom_range(0, 1) == 1) ? PRIV_SUPERVISOR : PRIV_USER;
      if ($urandom_range(0, 7) == 0) priv = PRIV_MACHINE;
      sfence_all();
      set_context(mode, priv, 16'($urandom_range(1, 3)), 1'($urandom), 1'($urandom));
      if ($urandom_range(0, 2) == 0) random_pmp(6);
      build_table(($urandom_range(0, 1) == 1) ? 12 : MAX_LEAVES);
      ready_percent = $urandom_range(20, 100);
      delay_max = $urandom_range(0, 12);
      $display("tlb.%s: segment %0d, %s, %s, ASID %0d, %0d leaves, walker ready %0d%%", name,
               segment, mode.name(), priv.name(), ctx.asid, leaves.size(), ready_percent);
      for (int count = 0; count < 600; count++) begin
        drive_lookups($urandom_range(0, 99));
        step();
      end

      // Change only the ASID and the checks of the context, keeping the entries
      set_context(mode, ($urandom_range(0, 1) == 1) ? PRIV_SUPERVISOR : PRIV_USER,
                  16'($urandom_range(1, 3)), 1'($urandom), 1'($urandom));
      for (int count = 0; count < 300; count++) begin
        drive_lookups(80);
        step();
      end
    end
    require("DTLB hit", count_hits);
    require("DTLB miss", count_misses);
    require("page fault", count_page_faults);
    require("access fault", count_access_faults);
    require("walker backpressure", count_stall_cycles);
    require("physical lookup", count_physical);
    end_case(name);
  endtask

  // Misses on every pipe in one cycle, and misses while a walk is in flight
  task automatic case_multi_miss();
    start_case("multi_miss");
    open_pmp();
    for (int segment = 0; segment < 6; segment++) begin
      sfence_all();
      set_context(SATP_SV39, PRIV_SUPERVISOR, 16'd2, 1'b1, 1'b0);
      build_table(MAX_LEAVES);
      ready_percent = $urandom_range(30, 100);
      delay_max = $urandom_range(2, 12);
      for (int count = 0; count < 400; count++) begin
        drive_lookups(95);
        step();
      end
      // Retire the table's entries so the next segment misses again
      drain();
    end
    require("two pipes missing in one cycle", count_multi_miss);
    require("three pipes missing in one cycle", count_three_miss);
    require("miss while a walk is in flight", count_miss_in_flight);
    require("walk pick", count_walk_picks);
    end_case("multi_miss");
  endtask

  // Every permission combination against every privilege, SUM and MXR
  task automatic case_perm();
    int combos;
    start_case("perm");
    open_pmp();
    leaves.delete();
    combos = 0;
    for (int code = 0; code < 128; code++) begin
      logic [63:0] pte;
      logic [ 2:0] rwx;
      rwx = 3'(code);
      if ((rwx == 3'b000) || (rwx == 3'b010) || (rwx == 3'b110)) continue;
      pte = '0;
      pte[0] = 1'b1;
      pte[PTE_R] = rwx[0];
      pte[PTE_W] = rwx[1];
      pte[PTE_X] = rwx[2];
      pte[PTE_U] = code[3];
      pte[PTE_A] = code[4];
      pte[PTE_D] = code[5];
      pte[PTE_G] = code[6];
      pte[53:10] = 44'(code + 16'h100);
      add_leaf((vpn_t'(code) + 36'h40), 0, pte, 1'b0, 1'b0);
      combos++;
    end
    $display("tlb.perm: %0d leaf encodings", combos);
    for (int context_code = 0; context_code < 16; context_code++) begin
      priv_e priv;
      priv = context_code[0] ? PRIV_SUPERVISOR : PRIV_USER;
      set_context(context_code[3] ? SATP_SV48 : SATP_SV39, priv, 16'd5, context_code[1],
                  context_code[2]);
      for (int code = 0; code < 128; code++) begin
        for (int store = 0; store < 2; store++) begin
          issue({(vpn_t'(code) + 36'h40), 12'(8 * code)}, 1'(store));
        end
      end
      drain();
    end
    require("page fault", count_page_faults);
    end_case("perm");
  endtask

  // PMP maps against every mode, with the CSR rules checked by read-back
  task automatic case_pmp();
    start_case("pmp");
    for (int round = 0; round < 40; round++) begin
      apply_reset(2);
      random_pmp($urandom_range(4, 30));
      check_pmp_readback();
      for (int mode_code = 0; mode_code < 3; mode_code++) begin
        priv_e priv;
        priv = (mode_code == 0) ? PRIV_MACHINE : (mode_code == 1) ? PRIV_SUPERVISOR : PRIV_USER;
        set_context(SATP_BARE, priv, '0, 1'b0, 1'b0);
        for (int count = 0; count < 60; count++) begin
          for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
            int entry;
            logic [39:0] around;
            entry = $urandom_range(0, PMP_ENTRIES - 1);
            around = {model_addr[entry], 2'b00} + 40'($signed($urandom_range(0, 64)) - 32);
            lookup_valid[pipe] = 1'b1;
            lookup_addr[pipe] = {8'd0, around & ~40'h7};
            if ($urandom_range(0, 3) == 0) lookup_addr[pipe] = {8'd0, 40'($urandom) << 3};
            lookup_store[pipe] = (pipe < ADDR_PIPE_COUNT) && 1'($urandom);
          end
          step();
        end
      end
    end
    require("access fault", count_access_faults);
    end_case("pmp");
  endtask

  // Fill entries of two ASIDs, global and not, and remove them with each SFENCE.VMA form
  task automatic case_sfence();
    start_case("sfence");
    open_pmp();
    for (int round = 0; round < 64; round++) begin
      sfence_req_t request;
      logic [15:0] asids[2] = '{16'd7, 16'd9};
      sfence_all();
      set_context(SATP_SV39, PRIV_SUPERVISOR, asids[0], 1'b1, 1'b0);
      sv48 = 1'b0;
      build_table(12);

      // Touch every leaf from both ASIDs
      for (int side = 0; side < 2; side++) begin
        set_context(SATP_SV39, PRIV_SUPERVISOR, asids[side], 1'b1, 1'b0);
        foreach (leaves[index]) issue({index[35:0], 12'd0}, 1'b0);
        drain();
      end

      // Remove by one of the four forms
      request.vaddr_given = round[0];
      request.asid_given = round[1];
      request.asid = round[2] ? asids[1] : asids[0];
      request.vpn = VPN_WIDTH'(random_vaddr() >> PAGE_OFFSET_WIDTH);
      if (round[3]) begin
        // Overtake a walk in flight, or meet its response in the same cycle
        ready_percent = 100;
        delay_max = round[4] ? 0 : 8;
        lookup_valid[1] = 1'b1;
        lookup_addr[1] = {36'h0_0000_1234 + 36'(round), 12'd0};
        step();
        step();
        // With no delay the response lands in the SFENCE.VMA cycle
        if (round[4]) step();
      end
      sfence_valid = 1'b1;
      sfence = request;
      step();
      #1;
      if (!sfence_done) note_error("SFENCE.VMA done missing");
      ready_percent = 70;
      delay_max = 6;
      drain();

      // Every key is now either held or removed, and the lookups say which
      for (int side = 0; side < 2; side++) begin
        set_context(SATP_SV39, PRIV_SUPERVISOR, asids[side], 1'b1, 1'b0);
        foreach (leaves[index]) issue({index[35:0], 12'd8}, 1'b0);
        drain();
      end
    end
    require("SFENCE.VMA", count_sfences);
    require("DTLB miss", count_misses);
    end_case("sfence");
  endtask

  // Reset with walks and lookups in flight, then a lookup in the first cycle after it
  task automatic case_reset();
    int traffic;
    start_case("reset");
    for (int round = 0; round < 20; round++) begin
      open_pmp();
      set_context(SATP_SV48, PRIV_SUPERVISOR, 16'd3, 1'b1, 1'b1);
      build_table(16);
      traffic = $urandom_range(5, 200);
      for (int count = 0; count < traffic; count++) begin
        drive_lookups(90);
        step();
      end
      apply_reset($urandom_range(1, 4));
      // The DTLB is empty after reset, so every page must miss once
      foreach (leaves[index])
      key_state[expect_access({index[35:0], 12'd0}, 1'b0).key] = KEY_MUST_MISS;
      ctx = '{priv: PRIV_MACHINE, mode: SATP_BARE, asid: '0, sum: 1'b0, mxr: 1'b0};
      lookup_valid[0] = 1'b1;
      lookup_addr[0] = 48'h00_0000_1000;
      step();
      step();
      step();
      open_pmp();
      set_context(SATP_SV48, PRIV_SUPERVISOR, 16'd3, 1'b1, 1'b1);
      for (int count = 0; count < 200; count++) begin
        drive_lookups(90);
        step();
      end
    end
    end_case("reset");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------------

  initial begin
    string name;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", name)) name = "random";
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("tlb: case %s, seed %0d", name, seed);
    clear_stimulus();
    walk_req_ready = 1'b0;
    walk_resp_valid = 1'b0;
    walk_resp = '0;
    case (name)
      "random": case_random($sformatf("random_seed%0d", seed), 8);
      "perm": case_perm();
      "pmp": case_pmp();
      "sfence": case_sfence();
      "reset": case_reset();
      "multi_miss": case_multi_miss();
      default: $display("TEST tlb.%s FAIL unknown case", name);
    endcase
    $finish;
  end

endmodule
