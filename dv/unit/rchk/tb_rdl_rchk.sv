// Retire check testbench

module tb_rdl_rchk;
  import rdl_pkg::*;
  import rdl_rchk_pkg::*;

  localparam int unsigned ENTRIES = LQ_DEPTH;
  localparam int unsigned LANE_WIDTH = 8;
  localparam int unsigned MAX_ERRORS = 8;
  localparam int unsigned PENDING_LIMIT = 6;
  localparam int unsigned BOUNDARY_REACH = 8;

  typedef logic [DW_BYTES-1:0][LANE_WIDTH-1:0] lanes_t;

  typedef struct {
    int seq;
    dw_addr_t dw_addr;
    byte_mask_t byte_mask;
    lanes_t lanes;
    mdp_index_t mdp_index;
  } model_store_t;

  typedef struct {
    logic performed;
    int boundary;
    dw_addr_t dw_addr;
    byte_mask_t byte_mask;
    byte_mask_t second_mask;
    logic page_cross;
    int side;
    logic part;
    logic part_second;
    lanes_t lanes;
    byte_mask_t bits;
    logic marked;
    logic oldest;
  } model_load_t;

  // Knobs of one test case
  string test_name;
  int unsigned cycles;
  int unsigned retire_percent;
  int unsigned store_percent;
  int unsigned split_percent;
  int unsigned reload_percent;
  int unsigned flush_percent;
  int unsigned event_percent;
  int unsigned split_load_percent;
  int unsigned part_load_percent;

  // Design ports
  logic clk_i;
  logic rst_ni;
  logic [STAGE_COUNT-1:0] sq_rchk_stage_valid_i;
  rchk_store_t [STAGE_COUNT-1:0] sq_rchk_stage_i;
  lanes_t [STAGE_COUNT-1:0] sq_rchk_stage_lanes_i;
  logic [STAGE_COUNT-1:0] sq_rchk_check_valid_i;
  rchk_load_t [ENTRIES-1:0] lq_rchk_load_i;
  lanes_t [ENTRIES-1:0] lq_rchk_load_lanes_i;
  ppn_t [SIDE_TABLE_DEPTH-1:0] lq_rchk_side_ppn_i;
  byte_mask_t [ENTRIES-1:0] rchk_lq_set_o;
  byte_mask_t [ENTRIES-1:0] rchk_lq_clear_o;
  rchk_setter_t [ENTRIES-1:0] rchk_lq_setter_o;
  logic [STAGE_COUNT-1:0] rchk_mdp_store_set_o;
  mdp_index_t [STAGE_COUNT-1:0] rchk_mdp_store_index_o;
  rchk_line_event_t dc_rchk_line_event_i;
  logic [ENTRIES-1:0] rchk_lq_mark_o;
  logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_valid_i;
  line_addr_t [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] agu_rchk_line_i;
  logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] rchk_agu_line_mark_o;
  byte_mask_t [ENTRIES-1:0] lq_rchk_exception_i;
  logic [ENTRIES-1:0] lq_rchk_marked_i;
  logic [ENTRIES-1:0] lq_rchk_oldest_i;
  logic [ENTRIES-1:0] rchk_lq_replay_o;

  rdl_rchk #(
      .LQ_ENTRIES(ENTRIES),
      .BYTE_WIDTH(LANE_WIDTH)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sq_rchk_stage_valid_i(sq_rchk_stage_valid_i),
      .sq_rchk_stage_i(sq_rchk_stage_i),
      .sq_rchk_stage_lanes_i(sq_rchk_stage_lanes_i),
      .sq_rchk_check_valid_i(sq_rchk_check_valid_i),
      .lq_rchk_load_i(lq_rchk_load_i),
      .lq_rchk_load_lanes_i(lq_rchk_load_lanes_i),
      .lq_rchk_side_ppn_i(lq_rchk_side_ppn_i),
      .rchk_lq_set_o(rchk_lq_set_o),
      .rchk_lq_clear_o(rchk_lq_clear_o),
      .rchk_lq_setter_o(rchk_lq_setter_o),
      .rchk_mdp_store_set_o(rchk_mdp_store_set_o),
      .rchk_mdp_store_index_o(rchk_mdp_store_index_o),
      .dc_rchk_line_event_i(dc_rchk_line_event_i),
      .rchk_lq_mark_o(rchk_lq_mark_o),
      .agu_rchk_line_valid_i(agu_rchk_line_valid_i),
      .agu_rchk_line_i(agu_rchk_line_i),
      .rchk_agu_line_mark_o(rchk_agu_line_mark_o),
      .lq_rchk_exception_i(lq_rchk_exception_i),
      .lq_rchk_marked_i(lq_rchk_marked_i),
      .lq_rchk_oldest_i(lq_rchk_oldest_i),
      .rchk_lq_replay_o(rchk_lq_replay_o)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  // Coverage of the random run
  int unsigned count_set;
  int unsigned count_clear;
  int unsigned count_pair;
  int unsigned count_mark;
  int unsigned count_split;
  int unsigned count_split_load;
  int unsigned count_second_touch;
  int unsigned count_second_mark;
  int unsigned count_part_load;
  int unsigned count_part_touch;
  int unsigned count_part_mark;

  // Model state
  model_store_t pending[$];
  model_store_t staged[$];
  model_load_t loads[ENTRIES];
  int next_seq;
  int error_count;
  string first_error;

  // Expected outputs of the current cycle
  byte_mask_t expect_set[ENTRIES];
  byte_mask_t expect_clear[ENTRIES];
  logic expect_setter_valid[ENTRIES];
  mdp_index_t expect_setter_index[ENTRIES];
  logic expect_mark[ENTRIES];
  logic expect_replay[ENTRIES];
  logic [STAGE_COUNT-1:0] expect_store_set;
  logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] expect_pipe_mark;

  // Small address and value pools, so that matches and mismatches both occur
  // The pool also holds the last doubleword of a page, the first one of the next page and the
  // first one of an unrelated page, which the side table can name for a page-crossing load.
  localparam dw_addr_t DW_BASE = 37'h0_1234_5670;
  localparam int unsigned DW_PAGE_BITS = PAGE_OFFSET_WIDTH - DW_OFFSET_WIDTH;
  localparam dw_addr_t PAGE_END = DW_BASE | dw_addr_t'((1 << DW_PAGE_BITS) - 1);
  localparam ppn_t BASE_PPN = ppn_t'(DW_BASE >> DW_PAGE_BITS);
  localparam ppn_t FAR_PPN = BASE_PPN + ppn_t'(5);
  localparam logic [LANE_WIDTH-1:0] VALUE_POOL[3] = '{8'h00, 8'ha5, 8'h5a};

  ppn_t side_ppn[SIDE_TABLE_DEPTH];

  function automatic dw_addr_t page_start(ppn_t ppn);
    return {ppn, DW_PAGE_BITS'(0)};
  endfunction

  function automatic dw_addr_t random_dw_addr();
    dw_addr_t line_part;
    dw_addr_t dw_part;
    int unsigned pick;
    line_part = dw_addr_t'($urandom_range(1, 0)) << DW_LINE_LSB;
    pick = $urandom_range(5, 0);
    case (pick)
      0: dw_part = 0;
      1: dw_part = 1;
      2: dw_part = 7;
      3: return PAGE_END;
      4: return PAGE_END + 1;
      default: return page_start(FAR_PPN) + dw_addr_t'($urandom_range(1, 0));
    endcase
    return DW_BASE + line_part + dw_part;
  endfunction

  // Doublewords of both parts, by the load's own rule
  // A part performed alone lies in the page of its side table entry, one doubleword before or
  // after the page offset of the other part, which the load's address names.
  function automatic dw_addr_t first_dw(model_load_t load);
    if (load.part && !load.part_second) begin
      return page_start(side_ppn[load.side]) + dw_addr_t'((load.dw_addr - 1) % (1 << DW_PAGE_BITS));
    end
    return load.dw_addr;
  endfunction

  function automatic dw_addr_t second_dw(model_load_t load);
    if (load.part) begin
      return load.part_second ?
          page_start(side_ppn[load.side]) + dw_addr_t'((load.dw_addr + 1) % (1 << DW_PAGE_BITS)) :
          load.dw_addr;
    end
    return load.page_cross ? page_start(side_ppn[load.side]) : load.dw_addr + 1;
  endfunction

  // A part counts for a mark when it has performed, and the side table part always has
  function automatic logic part_marked(model_load_t load, logic second, line_addr_t line);
    logic counts;
    counts = second ? (load.second_mask != '0) : (load.byte_mask != '0);
    if (!load.part && !second) begin
      counts = 1'b1;
    end
    if (load.part && (load.part_second == second)) begin
      counts = 1'b1;
    end
    return counts && (line_addr_t'((second ? second_dw(load) : first_dw(load)) >> DW_LINE_LSB) == line);
  endfunction

  // Pick new side table pages, sometimes the next page and sometimes an unrelated one
  function automatic void random_side();
    for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
      side_ppn[k] = $urandom_range(1, 0) ? BASE_PPN + 1 : FAR_PPN;
    end
  endfunction

  function automatic lanes_t random_lanes();
    lanes_t lanes;
    for (int b = 0; b < DW_BYTES; b++) begin
      lanes[b] = VALUE_POOL[$urandom_range(2, 0)];
    end
    return lanes;
  endfunction

  function automatic byte_mask_t random_mask();
    mem_size_e size;
    logic [DW_OFFSET_WIDTH-1:0] offset;
    size   = mem_size_e'($urandom_range(3, 0));
    offset = DW_OFFSET_WIDTH'($urandom_range(7, 0));
    offset = offset & ~((DW_OFFSET_WIDTH'(1) << size) - DW_OFFSET_WIDTH'(1));
    return size_byte_mask(size, offset);
  endfunction

  function automatic sq_ptr_t seq_to_ptr(int seq);
    sq_ptr_t ptr;
    ptr.index = SQ_INDEX_WIDTH'(seq % SQ_DEPTH);
    ptr.wrap  = 1'((seq / SQ_DEPTH) % 2);
    return ptr;
  endfunction

  function automatic int head_seq();
    return (pending.size() > 0) ? pending[0].seq : next_seq;
  endfunction

  function automatic void fail(string message);
    if (error_count == 0) begin
      first_error = message;
    end
    if (error_count < MAX_ERRORS) begin
      $display("mismatch at %0t: %s", $time, message);
    end
    error_count++;
  endfunction

  // Model store and load setup
  function automatic void push_store(dw_addr_t dw_addr, byte_mask_t byte_mask, lanes_t lanes,
                                     mdp_index_t mdp_index);
    model_store_t store;
    store.seq = next_seq;
    store.dw_addr = dw_addr;
    store.byte_mask = byte_mask;
    store.lanes = lanes;
    store.mdp_index = mdp_index;
    pending.push_back(store);
    next_seq++;
  endfunction

  // Both doublewords of a split store, under one pointer
  function automatic void push_split(dw_addr_t dw_addr, byte_mask_t first_mask,
                                     byte_mask_t second_mask, lanes_t lanes,
                                     mdp_index_t mdp_index);
    push_store(dw_addr, first_mask, lanes, mdp_index);
    next_seq--;
    push_store(dw_addr + 1, second_mask, lanes, mdp_index);
  endfunction

  function automatic void set_load(int entry, logic performed, int boundary, dw_addr_t dw_addr,
                                   byte_mask_t byte_mask, lanes_t lanes);
    loads[entry].performed = performed;
    loads[entry].boundary = boundary;
    loads[entry].dw_addr = dw_addr;
    loads[entry].byte_mask = byte_mask;
    loads[entry].second_mask = '0;
    loads[entry].page_cross = 1'b0;
    loads[entry].side = 0;
    loads[entry].part = 1'b0;
    loads[entry].part_second = 1'b0;
    loads[entry].lanes = lanes;
    loads[entry].bits = '0;
    loads[entry].marked = 1'b0;
    loads[entry].oldest = 1'b0;
  endfunction

  // A split load of the given size whose first part starts at the offset
  function automatic void make_split(int entry, mem_size_e size, int offset, int side);
    loads[entry].byte_mask = size_byte_mask(size, DW_OFFSET_WIDTH'(offset));
    loads[entry].second_mask = byte_mask_t'((16'(size_byte_mask(size, '0)) << offset) >> DW_BYTES);
    loads[entry].page_cross = (loads[entry].dw_addr == PAGE_END);
    loads[entry].side = side;
  endfunction

  // Turn a split load into one whose given part performed alone, when a side table entry holds
  // that part's page. The other part has performed too, or names a doubleword in another page
  // with its lanes left out.
  function automatic logic make_part(int entry, logic second, logic other_done);
    dw_addr_t part_dw;
    dw_addr_t other_dw;
    int side;
    part_dw  = second ? second_dw(loads[entry]) : loads[entry].dw_addr;
    other_dw = second ? loads[entry].dw_addr : second_dw(loads[entry]);
    side = -1;
    for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
      if (side_ppn[k] == ppn_t'(part_dw >> DW_PAGE_BITS)) begin
        side = k;
      end
    end
    if (side < 0) begin
      return 1'b0;
    end
    loads[entry].part = 1'b1;
    loads[entry].part_second = second;
    loads[entry].side = side;
    loads[entry].page_cross = 1'b0;
    loads[entry].dw_addr = other_dw;
    if (!other_done) begin
      loads[entry].dw_addr = page_start(FAR_PPN + 3) + dw_addr_t'(other_dw % (1 << DW_PAGE_BITS));
      if (second) begin
        loads[entry].byte_mask = '0;
      end else begin
        loads[entry].second_mask = '0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void random_load(int entry);
    int boundary;
    boundary = head_seq() - 2 + int'($urandom_range(6, 0));
    if (boundary > next_seq) begin
      boundary = next_seq;
    end
    set_load(entry, $urandom_range(99, 0) < 75, boundary, random_dw_addr(), random_mask(),
             random_lanes());
    if ($urandom_range(99, 0) < split_load_percent) begin
      mem_size_e size;
      size = mem_size_e'($urandom_range(3, 1));
      make_split(entry, size, 8 - int'($urandom_range((1 << size) - 1, 1)),
                 int'($urandom_range(SIDE_TABLE_DEPTH - 1, 0)));
      count_split_load++;
      if ($urandom_range(99, 0) < part_load_percent) begin
        count_part_load += make_part(entry, 1'($urandom_range(1, 0)), 1'($urandom_range(1, 0)));
      end
    end
    loads[entry].oldest = 1'($urandom_range(1, 0));
  endfunction

  function automatic void clear_pipe_lines();
    agu_rchk_line_valid_i = '0;
    agu_rchk_line_i = '0;
    dc_rchk_line_event_i = '0;
  endfunction

  // Apply the retiring stores in program order, so the youngest writer of a byte stands
  function automatic void compute_expect(int retire_count);
    int owner  [DW_BYTES];
    int setter;
    expect_store_set = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      expect_set[e]   = '0;
      expect_clear[e] = '0;
      for (int b = 0; b < DW_BYTES; b++) begin
        owner[b] = -1;
      end
      for (int k = 0; k < retire_count; k++) begin
        if (loads[e].performed && (staged[k].seq < loads[e].boundary)) begin
          for (int b = 0; b < DW_BYTES; b++) begin
            if (staged[k].byte_mask[b] &&
                ((loads[e].byte_mask[b] && (staged[k].dw_addr == first_dw(loads[e]))) ||
                 (loads[e].second_mask[b] && (staged[k].dw_addr == second_dw(loads[e]))))) begin
              count_second_touch += loads[e].second_mask[b] ? 1 : 0;
              count_part_touch += (loads[e].part &&
                  ((loads[e].part_second ? loads[e].second_mask[b] : loads[e].byte_mask[b]))) ? 1 : 0;
              owner[b] = k;
              expect_set[e][b] = staged[k].lanes[b] != loads[e].lanes[b];
              expect_clear[e][b] = staged[k].lanes[b] == loads[e].lanes[b];
            end
          end
        end
      end
      setter = -1;
      for (int b = 0; b < DW_BYTES; b++) begin
        if (expect_set[e][b]) begin
          expect_store_set[owner[b]] = 1'b1;
          setter = (owner[b] > setter) ? owner[b] : setter;
        end
      end
      expect_setter_valid[e] = setter >= 0;
      expect_setter_index[e] = (setter >= 0) ? staged[setter].mdp_index : '0;
      expect_mark[e] = dc_rchk_line_event_i.valid && loads[e].performed &&
          (part_marked(loads[e], 1'b0, dc_rchk_line_event_i.line_addr) ||
           part_marked(loads[e], 1'b1, dc_rchk_line_event_i.line_addr));
      if (expect_mark[e] && !loads[e].part &&
          (line_addr_t'(loads[e].dw_addr >> DW_LINE_LSB) != dc_rchk_line_event_i.line_addr)) begin
        count_second_mark++;
      end
      if (expect_mark[e] && loads[e].part &&
          part_marked(loads[e], loads[e].part_second, dc_rchk_line_event_i.line_addr)) begin
        count_part_mark++;
      end
      expect_replay[e] = (loads[e].bits != '0) || (loads[e].marked && !loads[e].oldest);
    end
    for (int p = 0; p < PIPE_COUNT; p++) begin
      for (int t = 0; t < MARK_STAGE_COUNT; t++) begin
        expect_pipe_mark[p][t] = dc_rchk_line_event_i.valid && agu_rchk_line_valid_i[p][t] &&
            (agu_rchk_line_i[p][t] == dc_rchk_line_event_i.line_addr);
      end
    end
  endfunction

  function automatic void drive_loads();
    for (int e = 0; e < ENTRIES; e++) begin
      lq_rchk_load_i[e].performed = loads[e].performed;
      lq_rchk_load_i[e].sq_boundary = seq_to_ptr(loads[e].boundary);
      lq_rchk_load_i[e].dw_addr = loads[e].dw_addr;
      lq_rchk_load_i[e].byte_mask = loads[e].byte_mask;
      lq_rchk_load_i[e].second_mask = loads[e].second_mask;
      lq_rchk_load_i[e].page_cross = loads[e].page_cross;
      lq_rchk_load_i[e].side = side_index_t'(loads[e].side);
      lq_rchk_load_i[e].part = '{valid: loads[e].part, second: loads[e].part_second};
      lq_rchk_load_lanes_i[e] = loads[e].lanes;
      lq_rchk_exception_i[e] = loads[e].bits;
      lq_rchk_marked_i[e] = loads[e].marked;
      lq_rchk_oldest_i[e] = loads[e].oldest;
    end
    for (int k = 0; k < SIDE_TABLE_DEPTH; k++) begin
      lq_rchk_side_ppn_i[k] = side_ppn[k];
    end
  endfunction

  // Offer the two oldest pending stores for the next cycle
  function automatic void drive_stage();
    sq_rchk_stage_valid_i = '0;
    for (int s = 0; s < STAGE_COUNT; s++) begin
      sq_rchk_stage_i[s] = '0;
      sq_rchk_stage_lanes_i[s] = '0;
      if (s < pending.size()) begin
        sq_rchk_stage_valid_i[s] = 1'b1;
        sq_rchk_stage_i[s].sq_ptr = seq_to_ptr(pending[s].seq);
        sq_rchk_stage_i[s].dw_addr = pending[s].dw_addr;
        sq_rchk_stage_i[s].byte_mask = pending[s].byte_mask;
        sq_rchk_stage_i[s].mdp_index = pending[s].mdp_index;
        sq_rchk_stage_lanes_i[s] = pending[s].lanes;
      end
    end
  endfunction

  function automatic void compare(int retire_count);
    for (int e = 0; e < ENTRIES; e++) begin
      if (rchk_lq_set_o[e] !== expect_set[e]) begin
        fail($sformatf("entry %0d set %b, expected %b", e, rchk_lq_set_o[e], expect_set[e]));
      end
      if (rchk_lq_clear_o[e] !== expect_clear[e]) begin
        fail($sformatf("entry %0d clear %b, expected %b", e, rchk_lq_clear_o[e], expect_clear[e]));
      end
      if (rchk_lq_setter_o[e].valid !== expect_setter_valid[e]) begin
        fail($sformatf(
             "entry %0d setter valid %b, expected %b",
             e,
             rchk_lq_setter_o[e].valid,
             expect_setter_valid[e]
             ));
      end else if (expect_setter_valid[e] &&
                   (rchk_lq_setter_o[e].mdp_index !== expect_setter_index[e])) begin
        fail($sformatf(
             "entry %0d setter index %h, expected %h",
             e,
             rchk_lq_setter_o[e].mdp_index,
             expect_setter_index[e]
             ));
      end
      if (rchk_lq_mark_o[e] !== expect_mark[e]) begin
        fail($sformatf("entry %0d mark %b, expected %b", e, rchk_lq_mark_o[e], expect_mark[e]));
      end
      if (rchk_lq_replay_o[e] !== expect_replay[e]) begin
        fail($sformatf("entry %0d replay %b, expected %b", e, rchk_lq_replay_o[e], expect_replay[e]
             ));
      end
    end
    if (rchk_mdp_store_set_o !== expect_store_set) begin
      fail($sformatf("store set %b, expected %b", rchk_mdp_store_set_o, expect_store_set));
    end
    for (int k = 0; k < retire_count; k++) begin
      if (rchk_mdp_store_index_o[k] !== staged[k].mdp_index) begin
        fail($sformatf(
             "store %0d index %h, expected %h", k, rchk_mdp_store_index_o[k], staged[k].mdp_index));
      end
    end
    if (rchk_agu_line_mark_o !== expect_pipe_mark) begin
      fail($sformatf("pipe marks %b, expected %b", rchk_agu_line_mark_o, expect_pipe_mark));
    end
  endfunction

  // Outputs of the last cycle, for directed checks
  byte_mask_t seen_set[ENTRIES];
  byte_mask_t seen_clear[ENTRIES];
  rchk_setter_t seen_setter[ENTRIES];
  logic [STAGE_COUNT-1:0] seen_store_set;
  logic seen_replay[ENTRIES];
  logic seen_mark[ENTRIES];
  logic [PIPE_COUNT-1:0][MARK_STAGE_COUNT-1:0] seen_pipe_mark;

  // Run one cycle and let the LQ model take its result.
  // Every cycle runs in this one process, so its code is generated once and not once per caller.
  int step_retire;
  event step_start;
  event step_done;

  task automatic step(int retire_count);
    step_retire = retire_count;
    ->step_start;
    @(step_done);
  endtask

  initial begin
    forever begin
      @(step_start);
      if (step_retire > staged.size()) begin
        $fatal(1, "testbench retires %0d stores with %0d staged", step_retire, staged.size());
      end
      sq_rchk_check_valid_i = '0;
      for (int k = 0; k < step_retire; k++) begin
        sq_rchk_check_valid_i[k] = 1'b1;
      end
      drive_loads();
      compute_expect(step_retire);
      for (int k = 0; k < step_retire; k++) begin
        void'(pending.pop_front());
      end
      drive_stage();
      #3;
      compare(step_retire);
      for (int e = 0; e < ENTRIES; e++) begin
        seen_set[e] = rchk_lq_set_o[e];
        seen_clear[e] = rchk_lq_clear_o[e];
        seen_setter[e] = rchk_lq_setter_o[e];
        seen_replay[e] = rchk_lq_replay_o[e];
        seen_mark[e] = rchk_lq_mark_o[e];
      end
      seen_store_set = rchk_mdp_store_set_o;
      seen_pipe_mark = rchk_agu_line_mark_o;
      @(posedge clk_i);
      #1;
      staged.delete();
      for (int s = 0; s < STAGE_COUNT && s < pending.size(); s++) begin
        staged.push_back(pending[s]);
      end
      for (int e = 0; e < ENTRIES; e++) begin
        loads[e].bits   = (loads[e].bits & ~expect_clear[e]) | expect_set[e];
        loads[e].marked = loads[e].marked || expect_mark[e];
      end
      ->step_done;
    end
  end

  task automatic reset_design();
    rst_ni = 1'b0;
    sq_rchk_stage_valid_i = '0;
    sq_rchk_stage_i = '0;
    sq_rchk_stage_lanes_i = '0;
    sq_rchk_check_valid_i = '0;
    clear_pipe_lines();
    pending.delete();
    staged.delete();
    next_seq = 5;
    side_ppn[0] = FAR_PPN;
    side_ppn[1] = BASE_PPN + 1;
    for (int e = 0; e < ENTRIES; e++) begin
      set_load(e, 1'b0, next_seq, DW_BASE, '0, '0);
    end
    drive_loads();
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
  endtask

  // Directed checks on the last cycle
  function automatic void check_seen(int entry, byte_mask_t set, byte_mask_t clear, string what);
    $display("rchk: entry %0d, %s", entry, what);
    if ((seen_set[entry] !== set) || (seen_clear[entry] !== clear)) begin
      fail($sformatf(
           "%s: set %b clear %b, expected set %b clear %b",
           what,
           seen_set[entry],
           seen_clear[entry],
           set,
           clear
           ));
    end
  endfunction

  function automatic void check_setter(int entry, logic valid, mdp_index_t index, string what);
    if ((seen_setter[entry].valid !== valid) ||
        (valid && (seen_setter[entry].mdp_index !== index))) begin
      fail($sformatf(
           "%s: setter %b/%h, expected %b/%h",
           what,
           seen_setter[entry].valid,
           seen_setter[entry].mdp_index,
           valid,
           index
           ));
    end
  endfunction

  function automatic void check_flag(logic got, logic want, string what);
    $display("rchk: %s", what);
    if (got !== want) begin
      fail($sformatf("%s: %b, expected %b", what, got, want));
    end
  endfunction

  function automatic lanes_t fill_lanes(logic [LANE_WIDTH-1:0] value);
    lanes_t lanes;
    for (int b = 0; b < DW_BYTES; b++) begin
      lanes[b] = value;
    end
    return lanes;
  endfunction

  // A retiring store writes the value the load already read
  task automatic case_rewrite_match();
    lanes_t read_lanes;
    lanes_t other_lanes;
    read_lanes  = 64'h0000_0000_1122_3344;
    other_lanes = 64'h0000_0000_1122_33ff;
    push_store(DW_BASE, 8'h0f, read_lanes, 12'h101);
    push_store(DW_BASE, 8'h0f, other_lanes, 12'h102);
    push_store(DW_BASE, 8'h0f, read_lanes, 12'h103);
    set_load(0, 1'b1, next_seq, DW_BASE, 8'h0f, read_lanes);
    step(0);
    step(1);
    check_seen(0, 8'h00, 8'h0f, "same value");
    check_setter(0, 1'b0, '0, "same value");
    step(1);
    check_seen(0, 8'h01, 8'h0e, "different low byte");
    check_setter(0, 1'b1, 12'h102, "different low byte");
    check_flag(seen_store_set[0], 1'b1, "store set after a mismatch");
    step(1);
    check_seen(0, 8'h00, 8'h0f, "value written back");
    check_flag(seen_replay[0], 1'b1, "replay while the bit is set");
    step(0);
    check_flag(seen_replay[0], 1'b0, "replay after the bit is cleared");
  endtask

  // Two bytes overlap, one equal and one different
  task automatic case_partial_overlap();
    push_store(DW_BASE + 1, 8'h0c, 64'h0000_0000_aa55_0000, 12'h211);
    set_load(3, 1'b1, next_seq, DW_BASE + 1, 8'h0f, 64'h0000_0000_bb55_1234);
    step(0);
    step(1);
    check_seen(3, 8'h08, 8'h04, "byte 2 equal, byte 3 different");
    check_setter(3, 1'b1, 12'h211, "partial overlap");
    check_flag(seen_store_set[0], 1'b1, "store set");
    step(0);
    check_flag(seen_replay[3], 1'b1, "replay");
  endtask

  // Two stores retire together on the same byte
  task automatic case_pair_same_byte();
    lanes_t load_lanes;
    load_lanes = fill_lanes(8'h33);
    set_load(0, 1'b1, next_seq + 6, DW_BASE, 8'h01, load_lanes);
    set_load(1, 1'b1, next_seq + 6, DW_BASE + 1, 8'h03, load_lanes);
    push_store(DW_BASE, 8'h01, fill_lanes(8'h44), 12'h301);
    push_store(DW_BASE, 8'h01, fill_lanes(8'h33), 12'h302);
    step(0);
    step(2);
    check_seen(0, 8'h00, 8'h01, "older different, younger equal");
    check_setter(0, 1'b0, '0, "younger equal");
    check_flag(seen_store_set[0], 1'b0, "older store set");
    push_store(DW_BASE, 8'h01, fill_lanes(8'h33), 12'h303);
    push_store(DW_BASE, 8'h01, fill_lanes(8'h44), 12'h304);
    step(0);
    step(2);
    check_seen(0, 8'h01, 8'h00, "older equal, younger different");
    check_setter(0, 1'b1, 12'h304, "younger different");
    check_flag(seen_store_set[1], 1'b1, "younger store set");
    push_store(DW_BASE + 1, 8'h01, fill_lanes(8'h44), 12'h305);
    push_store(DW_BASE + 1, 8'h02, fill_lanes(8'h55), 12'h306);
    step(0);
    step(2);
    check_seen(1, 8'h03, 8'h00, "both different, other bytes");
    check_setter(1, 1'b1, 12'h306, "youngest setter");
    check_flag(seen_store_set[0], 1'b1, "older store set");
    check_flag(seen_store_set[1], 1'b1, "younger store set");
  endtask

  // Only loads younger than the store are checked
  task automatic case_boundary_age();
    lanes_t load_lanes;
    int store_seq;
    load_lanes = fill_lanes(8'h10);
    store_seq  = next_seq;
    push_store(DW_BASE + 7, 8'hff, fill_lanes(8'h20), 12'h401);
    set_load(4, 1'b1, store_seq, DW_BASE + 7, 8'hff, load_lanes);
    set_load(5, 1'b1, store_seq + 1, DW_BASE + 7, 8'hff, load_lanes);
    set_load(6, 1'b0, store_seq + 1, DW_BASE + 7, 8'hff, load_lanes);
    set_load(7, 1'b1, store_seq - 3, DW_BASE + 7, 8'hff, load_lanes);
    set_load(8, 1'b1, store_seq + 1, DW_BASE + 6, 8'hff, load_lanes);
    step(0);
    step(1);
    check_seen(4, 8'h00, 8'h00, "load at the store's own boundary");
    check_seen(5, 8'hff, 8'h00, "younger load");
    check_seen(6, 8'h00, 8'h00, "unperformed younger load");
    check_seen(7, 8'h00, 8'h00, "older load");
    check_seen(8, 8'h00, 8'h00, "other doubleword");
    check_setter(4, 1'b0, '0, "older load setter");
  endtask

  // Line events mark performed loads
  task automatic case_mark_line();
    line_addr_t line;
    line = line_addr_t'(DW_BASE >> DW_LINE_LSB);
    set_load(10, 1'b1, next_seq, DW_BASE, 8'h01, '0);
    set_load(11, 1'b1, next_seq, DW_BASE + 7, 8'h80, '0);
    set_load(12, 1'b0, next_seq, DW_BASE + 1, 8'h01, '0);
    set_load(13, 1'b1, next_seq, DW_BASE + 8, 8'h01, '0);
    loads[11].oldest = 1'b1;
    dc_rchk_line_event_i = '{valid: 1'b1, line_addr: line};
    step(0);
    check_flag(seen_mark[10], 1'b1, "performed load on the line");
    check_flag(seen_mark[11], 1'b1, "other doubleword of the line");
    check_flag(seen_mark[12], 1'b0, "unperformed load");
    check_flag(seen_mark[13], 1'b0, "next line");
    dc_rchk_line_event_i = '0;
    step(0);
    check_flag(seen_mark[10], 1'b0, "no event");
    check_flag(seen_replay[10], 1'b1, "marked, not oldest");
    check_flag(seen_replay[11], 1'b0, "marked, oldest at perform");
    check_flag(seen_replay[13], 1'b0, "not marked");
  endtask

  // Line events mark loads in the pipes
  task automatic case_mark_pipe();
    line_addr_t line;
    line = line_addr_t'(DW_BASE >> DW_LINE_LSB);
    dc_rchk_line_event_i = '{valid: 1'b1, line_addr: line};
    agu_rchk_line_valid_i[0][MARK_TAG] = 1'b1;
    agu_rchk_line_i[0][MARK_TAG] = line;
    agu_rchk_line_valid_i[0][MARK_DATA] = 1'b0;
    agu_rchk_line_i[0][MARK_DATA] = line;
    agu_rchk_line_valid_i[1][MARK_WB] = 1'b1;
    agu_rchk_line_i[1][MARK_WB] = line;
    agu_rchk_line_valid_i[1][MARK_TAG] = 1'b1;
    agu_rchk_line_i[1][MARK_TAG] = line + 1;
    step(0);
    check_flag(seen_pipe_mark[0][MARK_TAG], 1'b1, "pipe 0 TAG");
    check_flag(seen_pipe_mark[0][MARK_DATA], 1'b0, "pipe 0 DATA not valid");
    check_flag(seen_pipe_mark[1][MARK_WB], 1'b1, "pipe 1 WB");
    check_flag(seen_pipe_mark[1][MARK_TAG], 1'b0, "pipe 1 TAG other line");
    dc_rchk_line_event_i.valid = 1'b0;
    step(0);
    check_flag(seen_pipe_mark[0][MARK_TAG], 1'b0, "no event");
    clear_pipe_lines();

    // Loads in every stage of the load pipe, one on another line
    dc_rchk_line_event_i = '{valid: 1'b1, line_addr: line};
    for (int t = 0; t < MARK_STAGE_COUNT; t++) begin
      agu_rchk_line_valid_i[LOAD_PIPE][t] = 1'b1;
      agu_rchk_line_i[LOAD_PIPE][t] = (t == int'(MARK_DATA)) ? line + 1 : line;
    end
    agu_rchk_line_valid_i[0][MARK_DATA] = 1'b1;
    agu_rchk_line_i[0][MARK_DATA] = line;
    step(0);
    for (int t = 0; t < MARK_STAGE_COUNT; t++) begin
      check_flag(seen_pipe_mark[LOAD_PIPE][t], (t != int'(MARK_DATA)),
                 $sformatf("load pipe stage %0d", t));
    end
    check_flag(seen_pipe_mark[0][MARK_DATA], 1'b1, "pipe 0 DATA beside the load pipe");
    check_flag(seen_pipe_mark[1][MARK_DATA], 1'b0, "pipe 1 idle");
    dc_rchk_line_event_i.valid = 1'b0;
    step(0);
    check_flag(seen_pipe_mark[LOAD_PIPE][MARK_TAG], 1'b0, "load pipe, no event");
    clear_pipe_lines();
  endtask

  // Stores retire in consecutive cycles from a refilled stage
  task automatic case_back_to_back();
    lanes_t load_lanes;
    load_lanes = fill_lanes(8'h01);
    push_store(DW_BASE, 8'h01, fill_lanes(8'h02), 12'h501);
    push_store(DW_BASE, 8'h02, fill_lanes(8'h01), 12'h502);
    push_store(DW_BASE, 8'h04, fill_lanes(8'h02), 12'h503);
    push_store(DW_BASE, 8'h08, fill_lanes(8'h02), 12'h504);
    set_load(20, 1'b1, next_seq, DW_BASE, 8'h0f, load_lanes);
    step(0);
    step(1);
    check_seen(20, 8'h01, 8'h00, "first store");
    step(1);
    check_seen(20, 8'h00, 8'h02, "second store, next cycle");
    step(2);
    check_seen(20, 8'h0c, 8'h00, "third and fourth together");
    check_setter(20, 1'b1, 12'h504, "fourth store");
    step(0);
    check_flag(seen_replay[20], 1'b1, "replay after the stores");
  endtask

  // A split store checked as a pair: each doubleword acts on its own loads only
  task automatic case_split_pair();
    lanes_t store_lanes;
    store_lanes = fill_lanes(8'h5a);
    store_lanes[0] = 8'h11;
    push_split(DW_BASE + 7, 8'hc0, 8'h03, store_lanes, 12'h601);
    set_load(3, 1'b1, next_seq, DW_BASE + 7, 8'h80, fill_lanes(8'h77));
    set_load(4, 1'b1, next_seq, DW_BASE + 8, 8'h03, fill_lanes(8'h5a));
    set_load(5, 1'b1, next_seq, DW_BASE + 8, 8'h01, fill_lanes(8'h5a));
    set_load(6, 1'b1, next_seq - 1, DW_BASE + 8, 8'h03, fill_lanes(8'h00));
    step(0);
    step(2);
    check_seen(3, 8'h80, 8'h00, "first doubleword differs");
    check_seen(4, 8'h01, 8'h02, "second doubleword, one byte differs");
    check_seen(5, 8'h01, 8'h00, "second doubleword, lane 0 only");
    check_seen(6, 8'h00, 8'h00, "older load untouched");
    check_setter(4, 1'b1, 12'h601, "split store");
  endtask

  // A split load is checked and marked on both doublewords, each on its own lanes
  task automatic case_split_load();
    lanes_t load_lanes;
    line_addr_t next_line;
    load_lanes = fill_lanes(8'h33);
    side_ppn[0] = FAR_PPN;
    side_ppn[1] = BASE_PPN + 1;
    // Eight bytes at offset 5 of the last doubleword of a line, and at offset 3 of the last
    // doubleword of a page whose second part lies in the unrelated page of side entry 0
    set_load(0, 1'b1, next_seq + 4, DW_BASE + 7, '0, load_lanes);
    make_split(0, SIZE_DOUBLE, 5, 0);
    set_load(1, 1'b1, next_seq + 4, PAGE_END, '0, load_lanes);
    make_split(1, SIZE_DOUBLE, 3, 0);
    set_load(2, 1'b1, next_seq + 4, PAGE_END, '0, load_lanes);
    make_split(2, SIZE_WORD, 6, 1);
    push_store(DW_BASE + 8, 8'h44, fill_lanes(8'h44), 12'h701);
    push_store(DW_BASE + 7, 8'h40, fill_lanes(8'h33), 12'h702);
    step(0);
    step(2);
    check_seen(0, 8'h04, 8'h40, "second part differs, first part equal");
    check_setter(0, 1'b1, 12'h701, "second part setter");
    push_store(PAGE_END + 1, 8'h03, fill_lanes(8'h44), 12'h703);
    push_store(page_start(FAR_PPN), 8'h06, fill_lanes(8'h44), 12'h704);
    step(0);
    step(2);
    check_seen(1, 8'h06, 8'h00, "page crossing, side table page");
    check_seen(2, 8'h03, 8'h00, "page crossing, next page in side entry 1");
    check_setter(1, 1'b1, 12'h704, "side table page setter");
    next_line = line_addr_t'((DW_BASE + 8) >> DW_LINE_LSB);
    dc_rchk_line_event_i = '{valid: 1'b1, line_addr: next_line};
    step(0);
    check_flag(seen_mark[0], 1'b1, "line of the second part");
    check_flag(seen_mark[1], 1'b0, "page crossing load, other line");
    dc_rchk_line_event_i = '{valid: 1'b1, line_addr: line_addr_t'(page_start(FAR_PPN) >> DW_LINE_LSB)};
    step(0);
    check_flag(seen_mark[1], 1'b1, "line of the side table page");
    check_flag(seen_mark[2], 1'b0, "side entry 1 names the next page");
    dc_rchk_line_event_i = '{valid: 1'b1, line_addr: line_addr_t'((PAGE_END + 1) >> DW_LINE_LSB)};
    step(0);
    check_flag(seen_mark[1], 1'b0, "next page not named by side entry 0");
    check_flag(seen_mark[2], 1'b1, "next page named by side entry 1");
    dc_rchk_line_event_i = '0;
  endtask

  // A part performed alone is checked and marked in its side table page while the other part
  // waits, and both parts once the other part has performed
  task automatic case_part_load();
    lanes_t load_lanes;
    load_lanes = fill_lanes(8'h33);
    side_ppn[0] = BASE_PPN;
    side_ppn[1] = BASE_PPN + 1;
    // Eight bytes at offset 4 of the last doubleword of a page: the first part performed, the
    // second waits with its VA in the address
    set_load(0, 1'b1, next_seq + 6, PAGE_END, '0, load_lanes);
    make_split(0, SIZE_DOUBLE, 4, 1);
    check_flag(make_part(0, 1'b0, 1'b0), 1'b1, "first part placed in side entry 0");
    // The same access with its second part performed and the first part waiting
    set_load(1, 1'b1, next_seq + 6, PAGE_END, '0, load_lanes);
    make_split(1, SIZE_DOUBLE, 4, 1);
    check_flag(make_part(1, 1'b1, 1'b0), 1'b1, "second part placed in side entry 1");
    // A split load inside one page whose first part performed and whose second part is done too
    set_load(2, 1'b1, next_seq + 6, DW_BASE + 7, '0, load_lanes);
    make_split(2, SIZE_WORD, 6, 0);
    check_flag(make_part(2, 1'b0, 1'b1), 1'b1, "first part of a line-crossing load");
    push_store(PAGE_END, 8'hf0, fill_lanes(8'h44), 12'h801);
    push_store(PAGE_END + 1, 8'h0f, fill_lanes(8'h44), 12'h802);
    step(0);
    step(2);
    check_seen(0, 8'hf0, 8'h00, "first part alone, second part left out");
    check_seen(1, 8'h0f, 8'h00, "second part alone, first part left out");
    check_setter(0, 1'b1, 12'h801, "first part setter");
    push_store(DW_BASE + 7, 8'hc0, fill_lanes(8'h33), 12'h803);
    push_store(DW_BASE + 8, 8'h03, fill_lanes(8'h44), 12'h804);
    step(0);
    step(2);
    check_seen(2, 8'h03, 8'hc0, "both parts after the second part performed");
    dc_rchk_line_event_i = '{valid: 1'b1, line_addr: line_addr_t'(PAGE_END >> DW_LINE_LSB)};
    step(0);
    check_flag(seen_mark[0], 1'b1, "line of the first part alone");
    check_flag(seen_mark[1], 1'b0, "line of a first part that waits");
    dc_rchk_line_event_i = '{valid: 1'b1, line_addr: line_addr_t'((PAGE_END + 1) >> DW_LINE_LSB)};
    step(0);
    check_flag(seen_mark[0], 1'b0, "line of a second part that waits");
    check_flag(seen_mark[1], 1'b1, "line of the second part alone");
    dc_rchk_line_event_i = '{valid: 1'b1, line_addr: line_addr_t'((DW_BASE + 8) >> DW_LINE_LSB)};
    step(0);
    check_flag(seen_mark[2], 1'b1, "line of the second part after it performed");
    dc_rchk_line_event_i = '0;
  endtask

  // Random stores, loads, flushes and line events checked against the model
  task automatic case_random();
    for (int cycle = 0; cycle < int'(cycles); cycle++) begin
      int retire_count;
      int retire_limit;
      int store_count;
      if ((cycle % 5000) == 0) begin
        $display("rchk: cycle %0d, %0d errors", cycle, error_count);
      end
      if ($urandom_range(999, 0) < 5) begin
        random_side();
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (($urandom_range(
                99, 0
            ) < reload_percent) || (loads[e].boundary + int'(BOUNDARY_REACH) < head_seq())) begin
          random_load(e);
        end
      end
      retire_limit = (staged.size() < pending.size()) ? staged.size() : pending.size();
      if ((pending.size() > 0) && ($urandom_range(99, 0) < flush_percent)) begin
        int keep;
        keep = $urandom_range(pending.size() - 1, 0);
        // A flush never falls between the two doublewords of a split store
        if ((keep > 0) && (pending[keep].seq == pending[keep-1].seq)) begin
          keep--;
        end
        next_seq = pending[keep].seq;
        while (pending.size() > keep) begin
          void'(pending.pop_back());
        end
        retire_limit = (retire_limit < keep) ? retire_limit : keep;
        for (int e = 0; e < ENTRIES; e++) begin
          if (loads[e].boundary > next_seq) begin
            random_load(e);
          end
        end
      end
      store_count = $urandom_range(2, 0);
      for (int k = 0; k < store_count; k++) begin
        if ((pending.size() < PENDING_LIMIT - 1) && ($urandom_range(99, 0) < split_percent)) begin
          byte_mask_t split_mask;
          split_mask = byte_mask_t'(8'hff << $urandom_range(7, 1));
          push_split(random_dw_addr(), split_mask, ~split_mask & random_mask(), random_lanes(),
                     mdp_index_t'($urandom_range(4095, 0)));
          count_split++;
        end else if ((pending.size() < PENDING_LIMIT) && ($urandom_range(99, 0) < store_percent))
        begin
          push_store(random_dw_addr(), random_mask(), random_lanes(), mdp_index_t'($urandom_range(
                     4095, 0)));
        end
      end
      retire_count = 0;
      for (int k = 0; k < retire_limit; k++) begin
        if ((retire_count == k) && ($urandom_range(99, 0) < retire_percent)) begin
          retire_count++;
        end
      end
      clear_pipe_lines();
      if ($urandom_range(99, 0) < event_percent) begin
        dc_rchk_line_event_i.valid = 1'b1;
        dc_rchk_line_event_i.line_addr = line_addr_t'(random_dw_addr() >> DW_LINE_LSB);
      end
      for (int p = 0; p < PIPE_COUNT; p++) begin
        for (int t = 0; t < MARK_STAGE_COUNT; t++) begin
          agu_rchk_line_valid_i[p][t] = 1'($urandom_range(1, 0));
          agu_rchk_line_i[p][t] = line_addr_t'(random_dw_addr() >> DW_LINE_LSB);
        end
      end
      step(retire_count);
    end
  endtask

  always @(negedge clk_i) begin
    if (rst_ni) begin
      for (int e = 0; e < ENTRIES; e++) begin
        count_set += (rchk_lq_set_o[e] != '0) ? 1 : 0;
        count_clear += (rchk_lq_clear_o[e] != '0) ? 1 : 0;
        count_mark += rchk_lq_mark_o[e] ? 1 : 0;
      end
      count_pair += (sq_rchk_check_valid_i == 2'b11) ? 1 : 0;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    cycles = 20000;
    retire_percent = 60;
    store_percent = 70;
    split_percent = 10;
    reload_percent = 5;
    flush_percent = 2;
    event_percent = 20;
    error_count = 0;
    count_set = 0;
    count_clear = 0;
    count_pair = 0;
    count_mark = 0;
    count_split = 0;
    count_split_load = 0;
    count_second_touch = 0;
    count_second_mark = 0;
    split_load_percent = 25;
    part_load_percent = 40;
    count_part_load = 0;
    count_part_touch = 0;
    count_part_mark = 0;
    $display("rchk: case %s", test_name);

    reset_design();
    case (test_name)
      "random": case_random();
      "rewrite_match": case_rewrite_match();
      "partial_overlap": case_partial_overlap();
      "pair_same_byte": case_pair_same_byte();
      "boundary_age": case_boundary_age();
      "mark_line": case_mark_line();
      "mark_pipe": case_mark_pipe();
      "back_to_back": case_back_to_back();
      "split_pair": case_split_pair();
      "split_load": case_split_load();
      "part_load": case_part_load();
      default: fail($sformatf("unknown case %s", test_name));
    endcase
    step(0);

    if (test_name == "random") begin
      $display("rchk: %0d set results, %0d clear results, %0d paired retires, %0d marks, %0d split stores",
               count_set, count_clear, count_pair, count_mark, count_split);
      $display("rchk: %0d split loads, %0d second-part bytes checked, %0d second-part marks",
               count_split_load, count_second_touch, count_second_mark);
      $display("rchk: %0d loads with one part performed alone, %0d of its bytes checked, %0d marks of it",
               count_part_load, count_part_touch, count_part_mark);
      if ((count_set == 0) || (count_clear == 0) || (count_pair == 0) || (count_mark == 0) ||
          (count_split == 0) || (count_second_touch == 0) || (count_second_mark == 0)) begin
        fail("random run did not reach set, clear, paired retire, mark, split store and both parts of a split load");
      end
      if ((count_part_load == 0) || (count_part_touch == 0) || (count_part_mark == 0)) begin
        fail("random run did not check and mark a part performed alone");
      end
    end
    if (error_count == 0) begin
      $display("TEST rchk.%s PASS", test_name);
    end else begin
      $display("TEST rchk.%s FAIL %0d mismatches, first: %s", test_name, error_count, first_error);
    end
    $finish;
  end

endmodule
