// L1 data cache arrays

module rdl_dc
  import rdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Load pipe enable, rdl_lsuctl bit 0
    input logic top_dc_load_pipe_enable_i,

    // Tag reads, AG stage
    output logic [PIPE_COUNT-1:0] dc_agu_tag_block_ag_o,
    input logic [PIPE_COUNT-1:0] agu_dc_tag_read_valid_ag_i,
    input set_index_t [PIPE_COUNT-1:0] agu_dc_tag_read_set_ag_i,

    // Tag compare and bank arbitration, TAG stage
    input cache_tag_t [PIPE_COUNT-1:0] agu_dc_lookup_tag_tag_i,
    output dc_lookup_t [PIPE_COUNT-1:0] dc_agu_lookup_tag_o,
    input logic [PIPE_COUNT-1:0] agu_dc_bank_req_valid_tag_i,
    input dc_bank_req_t [PIPE_COUNT-1:0] agu_dc_bank_req_tag_i,
    input logic [PIPE_COUNT-1:0][BANK_COUNT-1:0] agu_dc_bank_hint_tag_i,
    output logic [PIPE_COUNT-1:0] dc_agu_bank_grant_tag_o,

    // Bank read data, DATA stage
    output data_t [PIPE_COUNT-1:0] dc_agu_read_data_o,

    // Drain write, WB stage
    input logic agu_dc_drain_write_valid_wb_i,
    input dc_drain_write_t agu_dc_drain_write_wb_i,
    input line_data_t sb_dc_drain_data_i,
    input line_mask_t sb_dc_drain_mask_i,
    output line_data_t dc_sb_drain_line_wb_o,

    // Drains beside the pipes
    input logic sb_dc_drain_start_valid_i,
    input dc_drain_start_t sb_dc_drain_start_i,
    output logic dc_sb_drain_start_ready_o,
    input line_data_t sb_dc_drain_next_data_i,
    output logic dc_sb_drain_done_o,

    // Known way of the store buffer head, never a victim
    input dc_way_drop_t sb_dc_head_way_i,

    // Victim choice
    input set_index_t mshr_dc_victim_set_i,
    input logic [WAY_COUNT-1:0] mshr_dc_victim_exclude_i,
    output logic dc_mshr_victim_valid_o,
    output way_index_t dc_mshr_victim_way_o,
    output mesi_e dc_mshr_victim_state_o,

    // Line operations
    input logic mshr_dc_line_valid_i,
    input dc_line_req_t mshr_dc_line_i,
    output logic dc_mshr_line_ready_o,
    output logic dc_mshr_line_resp_valid_o,
    output dc_line_resp_t dc_mshr_line_resp_o,
    output logic dc_mshr_line_done_o,

    // Snoop lookups
    input logic coh_dc_snoop_valid_i,
    input cluster_snoop_t coh_dc_snoop_i,
    output logic dc_coh_snoop_accept_o,
    output logic dc_coh_snoop_pinned_o,
    output logic dc_coh_snoop_result_valid_o,
    output mesi_e dc_coh_snoop_state_o,
    output line_data_t dc_coh_snoop_data_o,
    input logic [BEAT_COUNT-1:0] coh_dc_snoop_data_wait_i,

    // Lines leaving the cache
    output logic dc_top_line_gone_valid_o,
    output line_addr_t dc_top_line_gone_o,
    output logic dc_mshr_snoop_inv_valid_o,
    output line_addr_t dc_mshr_snoop_inv_line_o,

    // Lines that left their way or lost E or M
    output dc_way_drop_t dc_way_drop_o
);

  localparam int unsigned BANK_ADDR_WIDTH = SET_INDEX_WIDTH + WAY_INDEX_WIDTH - 1;
  localparam int unsigned HALF_BIT = WAY_INDEX_WIDTH - 1;
  localparam int unsigned PIPE_INDEX_WIDTH = $clog2(PIPE_COUNT);
  localparam int unsigned BEAT_BANKS = BANK_COUNT / BEAT_COUNT;

  typedef logic [BANK_ADDR_WIDTH-1:0] bank_addr_t;
  typedef logic [BANK_COUNT-1:0] bank_mask_t;
  typedef logic [WAY_COUNT-1:0] way_mask_t;
  typedef logic [PLRU_WIDTH-1:0] plru_t;
  typedef mesi_e [WAY_COUNT-1:0] set_state_t;
  typedef logic [PIPE_INDEX_WIDTH-1:0] pipe_index_t;

  // Drain between its bank grant and its write
  typedef struct packed {
    set_index_t set;
    way_index_t way;
    bank_mask_t banks;
  } drain_track_t;

  // Fill waiting for its tag and state write
  typedef struct packed {
    set_index_t set;
    way_index_t way;
    cache_tag_t tag;
    mesi_e state;
  } fill_tag_t;

  // Eviction waiting for its response
  typedef struct packed {
    way_index_t way;
    mesi_e state;
  } evict_resp_t;

  // One access to a data bank
  typedef struct packed {
    logic valid;
    logic write;
    logic half;
    bank_addr_t addr;
    data_t wdata;
  } bank_access_t;

  function automatic bank_addr_t bank_addr(set_index_t set, logic [HALF_BIT-1:0] way_low);
    return {set, way_low};
  endfunction

  // Cache state, held in rdl_dc_state
  set_state_t state_q[SET_COUNT];
  plru_t plru_q[SET_COUNT];

  // Tag stage
  logic [PIPE_COUNT-1:0] tag_block_q;
  set_index_t [PIPE_COUNT-1:0] tag_set_tag_q;
  cache_tag_t [PIPE_COUNT-1:0][WAY_COUNT-1:0] tags_tag;
  cache_tag_t [WAY_COUNT-1:0] side_tags;
  set_state_t [PIPE_COUNT-1:0] set_state_tag;
  way_mask_t [PIPE_COUNT-1:0] hit_ways_tag;

  // Bank arbitration
  bank_mask_t bank_busy_tag;
  bank_mask_t snoop_banks_tag;
  bank_mask_t hint_any_tag;
  bank_mask_t outside_busy_tag;
  logic drain_held_tag;
  logic [PIPE_COUNT-1:0] contend_tag;
  logic [PIPE_COUNT-1:0][PIPE_COUNT-1:0] wins_tag;
  logic [PIPE_COUNT-1:0] bank_grant_tag;
  logic [PIPE_COUNT-1:0] load_grant_tag;
  logic [PIPE_COUNT-1:0] plru_touch_data_q;
  set_index_t [PIPE_COUNT-1:0] plru_set_data_q;
  way_index_t [PIPE_COUNT-1:0] plru_way_data_q;
  bank_access_t [BANK_COUNT-1:0] bank_access;
  data_t [BANK_COUNT-1:0] bank_read_data;
  logic [PIPE_COUNT-1:0][BANK_INDEX_WIDTH-1:0] data_bank_data_q;

  // Drain tracking
  logic drain_grant_tag;
  drain_track_t drain_tag;
  logic drain_valid_data_q;
  drain_track_t drain_data_q;
  logic drain_valid_wb_q;
  drain_track_t drain_wb_q;
  data_t [BANK_COUNT-1:0] drain_merged_wb;

  // Line operations
  logic line_slot_q;
  logic line_slot_d;
  logic line_accept;
  mesi_e line_state;
  logic line_bank_access;
  logic [PIPE_COUNT-1:0] tag_block_d;
  logic fill_tag_valid_q;
  fill_tag_t fill_tag_q;
  logic evict_resp_valid_q;
  evict_resp_t evict_resp_q;
  logic line_done_q;

  // State write port
  logic state_write_valid;
  set_index_t state_write_set;
  way_index_t state_write_way;
  mesi_e state_write_value;

  // Victim choice
  way_mask_t victim_exclude;

  // Tag copy of snoops and evictions
  pipe_index_t side_copy_d;
  pipe_index_t side_copy_q;

  // Snoop lookup
  set_index_t snoop_set;
  cache_tag_t snoop_tag;
  logic slot_free;
  logic snoop_slot_d;
  logic snoop_slot_q;
  logic snoop_compare_q;
  logic snoop_read_q;
  logic snoop_second_q;
  logic snoop_data_wait;
  logic snoop_result_valid_q;
  logic snoop_busy;
  way_mask_t snoop_hit_ways;
  logic snoop_hit;
  way_index_t snoop_hit_way;
  mesi_e snoop_hit_state;
  mesi_e snoop_state_q;
  way_index_t snoop_way_q;
  logic snoop_state_write;
  mesi_e snoop_new_state;
  set_index_t evict_set_q;

  // Fill pins
  way_mask_t pin_exclude;

  // Drain pipeline beside the pipes
  logic start_fire;
  logic read_valid;
  logic read_reserve;
  set_index_t read_set;
  way_index_t read_way;
  bank_mask_t read_full_banks;
  bank_mask_t read_partial_banks;
  bank_mask_t read_banks;
  logic read_fits;
  logic read_grant;
  logic write_valid;
  set_index_t write_set;
  way_index_t write_way;
  bank_mask_t write_banks;
  line_data_t read_data;

  // Tag copies and lookup
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_pipe
    // Hold the set read in AG for the compare
    always_ff @(posedge clk_i) begin
      if (agu_dc_tag_read_valid_ag_i[pipe]) begin
        tag_set_tag_q[pipe] <= agu_dc_tag_read_set_ag_i[pipe];
      end
    end

    logic snoop_read_tags;

    assign snoop_read_tags = (side_copy_q == PIPE_INDEX_WIDTH'(pipe)) && snoop_slot_q;

    // Serve the fill tag write, the eviction tag read or the snoop set read on a blocked port
    rdl_dc_tag_copy u_tag_copy (
        .clk_i(clk_i),
        .pipe_read_valid_ag_i(agu_dc_tag_read_valid_ag_i[pipe] || snoop_read_tags),
        .pipe_read_set_ag_i(snoop_read_tags ? snoop_set : agu_dc_tag_read_set_ag_i[pipe]),
        .own_valid_i(tag_block_q[pipe] && !snoop_read_tags),
        .own_write_i(fill_tag_valid_q),
        .own_set_i(fill_tag_valid_q ? fill_tag_q.set : mshr_dc_line_i.set),
        .own_way_i(fill_tag_valid_q ? fill_tag_q.way : mshr_dc_line_i.way),
        .own_tag_i(fill_tag_q.tag),
        .tags_tag_o(tags_tag[pipe])
    );

    // Compare against the state as it is now
    always_comb begin
      logic [WAY_INDEX_WIDTH-1:0] hit_way;
      logic [  $bits(mesi_e)-1:0] hit_state;
      set_state_tag[pipe] = state_q[tag_set_tag_q[pipe]];
      hit_way = '0;
      hit_state = '0;
      for (int way = 0; way < WAY_COUNT; way++) begin
        hit_ways_tag[pipe][way] = (set_state_tag[pipe][way] != MESI_I) &&
            (tags_tag[pipe][way] == agu_dc_lookup_tag_tag_i[pipe]);
        if (hit_ways_tag[pipe][way]) begin
          hit_way |= way[WAY_INDEX_WIDTH-1:0];
          hit_state |= set_state_tag[pipe][way];
        end
      end
      dc_agu_lookup_tag_o[pipe].hit   = |hit_ways_tag[pipe];
      dc_agu_lookup_tag_o[pipe].way   = hit_way;
      dc_agu_lookup_tag_o[pipe].state = mesi_e'(hit_state);
    end
  end

  assign dc_agu_tag_block_ag_o = tag_block_q;

  // Hold banks for a line operation, a snoop data read or a drain. A drain's banks stay idle
  // in its DATA cycle too, so their outputs still hold the doublewords it read when it merges
  // and writes them in WB, and no line register is needed.
  assign bank_busy_tag = {BANK_COUNT{line_slot_q}} | snoop_banks_tag |
      (drain_valid_data_q ? drain_data_q.banks : '0) |
      (drain_valid_wb_q ? drain_wb_q.banks : '0) |
      (write_valid ? write_banks : '0);

  // Keep the banks of a snoop beat idle from its read until the agent has taken it, so the
  // bank outputs still hold the beat when the response register is free.
  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      snoop_banks_tag[bank] = coh_dc_snoop_data_wait_i[bank/BEAT_BANKS] ||
          ((bank < BEAT_BANKS) ? snoop_read_q : snoop_second_q);
    end
  end

  assign snoop_data_wait = coh_dc_snoop_data_wait_i != '0;

  // A drain waits while a line operation or a snoop is pending, so it cannot write a line that
  // is being evicted or snooped.
  assign snoop_busy = coh_dc_snoop_valid_i || snoop_slot_q || snoop_compare_q || snoop_read_q
      || snoop_second_q || snoop_data_wait;

  // The drain read stage takes its banks ahead of the pipes when it reserves them, and
  // otherwise only banks that no pipe may request. The pipes' hints come from registers, so
  // the grant, and the drain start behind it, do not wait for the TLB and the tag compare.
  always_comb begin
    hint_any_tag = '0;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      hint_any_tag |= agu_dc_bank_hint_tag_i[pipe];
    end
  end

  assign read_banks = read_full_banks | read_partial_banks;
  assign read_fits = read_valid && ((read_banks & bank_busy_tag) == '0);
  assign read_grant = read_fits && (read_reserve || ((read_banks & hint_any_tag) == '0));

  // Arbitrate between the pipes on their hints, so the grant waits for no tag compare
  // A pipe loses a shared bank to every pipe its request yields to. The AGU sets the yield
  // bits by LQ age, so the oldest load wins whatever its pipe. A pair with no yield bit goes
  // to the lower pipe, and a pair with both set to neither, so no bank is granted twice.
  assign outside_busy_tag = bank_busy_tag | (read_grant ? read_banks : '0);
  assign drain_held_tag = mshr_dc_line_valid_i || snoop_busy;

  // An empty hint also contends. The store buffer head's way lookup is a drain that names no
  // bank, and it must still be granted, or the head never drains.
  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      contend_tag[pipe] = ((agu_dc_bank_hint_tag_i[pipe] & outside_busy_tag) == '0) &&
          !(agu_dc_bank_req_tag_i[pipe].drain && drain_held_tag);
    end
  end

  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      for (int other = 0; other < PIPE_COUNT; other++) begin
        wins_tag[pipe][other] = !agu_dc_bank_req_tag_i[pipe].yields[other] &&
            ((pipe < other) || agu_dc_bank_req_tag_i[other].yields[pipe]);
      end
    end
  end

  always_comb begin
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      logic beaten;
      beaten = 1'b0;
      for (int other = 0; other < PIPE_COUNT; other++) begin
        if ((other != pipe) && contend_tag[other] && !wins_tag[pipe][other] &&
            ((agu_dc_bank_hint_tag_i[pipe] & agu_dc_bank_hint_tag_i[other]) != '0)) begin
          beaten = 1'b1;
        end
      end
      bank_grant_tag[pipe] = agu_dc_bank_req_valid_tag_i[pipe] && contend_tag[pipe] && !beaten;
      load_grant_tag[pipe] = bank_grant_tag[pipe] && !agu_dc_bank_req_tag_i[pipe].drain;
    end
  end

  // Run the drain pipeline: start, bank read, bank write
  rdl_dc_drain u_drain (
      .clk_i,
      .rst_ni,
      .start_valid_i(sb_dc_drain_start_valid_i),
      .start_i(sb_dc_drain_start_i),
      .start_ready_o(dc_sb_drain_start_ready_o),
      .start_fire_o(start_fire),
      .snoop_taken_i(snoop_slot_q || snoop_compare_q || snoop_read_q || snoop_second_q ||
                     snoop_data_wait),
      .snoop_waiting_i(coh_dc_snoop_valid_i),
      .line_waiting_i(mshr_dc_line_valid_i),
      .line_busy_i(line_slot_q || evict_resp_valid_q),
      .state_write_busy_i(fill_tag_valid_q || agu_dc_drain_write_valid_wb_i),
      .read_valid_o(read_valid),
      .read_reserve_o(read_reserve),
      .read_set_o(read_set),
      .read_way_o(read_way),
      .read_full_banks_o(read_full_banks),
      .read_partial_banks_o(read_partial_banks),
      .read_grant_i(read_grant),
      .write_valid_o(write_valid),
      .write_set_o(write_set),
      .write_way_o(write_way),
      .write_banks_o(write_banks)
  );

  // Write full doublewords from the entry in the read stage, which follows the head
  assign read_data = write_valid ? sb_dc_drain_next_data_i : sb_dc_drain_data_i;
  assign dc_sb_drain_done_o = write_valid;

  assign dc_agu_bank_grant_tag_o = bank_grant_tag;

  // Pick the granted drain
  always_comb begin
    drain_grant_tag = 1'b0;
    drain_tag = '0;
    for (int pipe = PIPE_COUNT - 1; pipe >= 0; pipe--) begin
      if (bank_grant_tag[pipe] && agu_dc_bank_req_tag_i[pipe].drain) begin
        drain_grant_tag = 1'b1;
        drain_tag.set   = agu_dc_bank_req_tag_i[pipe].set;
        drain_tag.way   = agu_dc_bank_req_tag_i[pipe].way;
        drain_tag.banks = agu_dc_bank_req_tag_i[pipe].banks;
      end
    end
  end

  // Advance the drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_data_q <= 1'b0;
      drain_valid_wb_q   <= 1'b0;
    end else begin
      drain_valid_data_q <= drain_grant_tag;
      drain_valid_wb_q   <= drain_valid_data_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_grant_tag) begin
      drain_data_q <= drain_tag;
    end
    if (drain_valid_data_q) begin
      drain_wb_q <= drain_data_q;
    end
  end

  // Merge the store bytes into the doublewords the drain read
  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_drain_line
    for (genvar byte_index = 0; byte_index < DW_BYTES; byte_index++) begin : g_byte
      localparam int unsigned LINE_BYTE = bank * DW_BYTES + byte_index;
      assign drain_merged_wb[bank][byte_index*8+:8] = sb_dc_drain_mask_i[LINE_BYTE] ?
          sb_dc_drain_data_i[LINE_BYTE*8+:8] : bank_read_data[bank][byte_index*8+:8];
    end
  end

  // Show the bytes the drain read to the store buffer's atomic ALU
  assign dc_sb_drain_line_wb_o = bank_read_data;

  // Raise ready the cycle after a request is seen. The slot owns every bank,
  // so it is not opened for a cycle in which a drain writes. A snoop takes the
  // slot first and keeps later slots closed until the agent holds both beats of its data.
  // A drain in the pipeline, a start and the head's lookup from its DATA cycle to its start also
  // keep the slot closed, so the head keeps the line its lookup found.
  assign slot_free = !line_slot_q && !drain_valid_data_q && !drain_valid_wb_q && !snoop_slot_q
      && !snoop_compare_q && !snoop_read_q && !snoop_second_q && !snoop_data_wait && !read_valid && !write_valid && !start_fire
      && !(sb_dc_drain_start_valid_i && sb_dc_drain_start_i.fresh);
  assign snoop_slot_d = coh_dc_snoop_valid_i && slot_free;
  assign line_slot_d = mshr_dc_line_valid_i && slot_free && !coh_dc_snoop_valid_i;
  assign line_accept = line_slot_q && mshr_dc_line_valid_i;
  assign line_state = state_q[mshr_dc_line_i.set][mshr_dc_line_i.way];
  assign line_bank_access = line_accept && ((mshr_dc_line_i.op == LINE_FILL) ||
      ((mshr_dc_line_i.op == LINE_EVICT) && (line_state == MESI_M)));

  // Read snoop and eviction tags from the load pipe's copy, or from pipe 0's while it is off
  assign side_copy_d = top_dc_load_pipe_enable_i ? PIPE_INDEX_WIDTH'(LOAD_PIPE) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_copy_q <= '0;
    end else if (snoop_slot_d || line_slot_d) begin
      side_copy_q <= side_copy_d;
    end
  end

  // Block tag ports: one copy for the eviction tag read, every copy for the fill tag write
  always_comb begin
    tag_block_d = '0;
    if (line_accept && (mshr_dc_line_i.op == LINE_FILL)) begin
      tag_block_d = '1;
    end
    if ((line_slot_d && (mshr_dc_line_i.op == LINE_EVICT)) || snoop_slot_d) begin
      tag_block_d[side_copy_d] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_slot_q <= 1'b0;
      tag_block_q <= '0;
      fill_tag_valid_q <= 1'b0;
      evict_resp_valid_q <= 1'b0;
      line_done_q <= 1'b0;
    end else begin
      line_slot_q <= line_slot_d;
      tag_block_q <= tag_block_d;
      fill_tag_valid_q <= line_accept && (mshr_dc_line_i.op == LINE_FILL);
      evict_resp_valid_q <= line_accept && (mshr_dc_line_i.op == LINE_EVICT);
      line_done_q <= fill_tag_valid_q || (line_accept && (mshr_dc_line_i.op == LINE_UPGRADE));
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_accept && (mshr_dc_line_i.op == LINE_FILL)) begin
      fill_tag_q.set   <= mshr_dc_line_i.set;
      fill_tag_q.way   <= mshr_dc_line_i.way;
      fill_tag_q.tag   <= mshr_dc_line_i.tag;
      fill_tag_q.state <= mshr_dc_line_i.state;
    end
    if (line_accept && (mshr_dc_line_i.op == LINE_EVICT)) begin
      evict_resp_q.way   <= mshr_dc_line_i.way;
      evict_resp_q.state <= line_state;
      evict_set_q        <= mshr_dc_line_i.set;
    end
  end

  assign dc_mshr_line_ready_o = line_slot_q;
  assign dc_mshr_line_done_o = line_done_q;
  assign dc_mshr_line_resp_valid_o = evict_resp_valid_q;
  // Read the side copy by a two-way select, since it is only ever pipe 0's or the load pipe's
  assign side_tags = (side_copy_q == PIPE_INDEX_WIDTH'(LOAD_PIPE)) ? tags_tag[LOAD_PIPE] : tags_tag[0];

  assign dc_mshr_line_resp_o.tag = side_tags[evict_resp_q.way];
  assign dc_mshr_line_resp_o.state = evict_resp_q.state;
  assign dc_mshr_line_resp_o.data = bank_read_data;

  // Snoop tag compare
  assign snoop_set = coh_dc_snoop_i.line_addr[SET_INDEX_WIDTH-1:0];
  assign snoop_tag = coh_dc_snoop_i.line_addr[LINE_ADDR_WIDTH-1:SET_INDEX_WIDTH];

  always_comb begin
    logic [WAY_INDEX_WIDTH-1:0] hit_way;
    logic [  $bits(mesi_e)-1:0] hit_state;
    hit_way   = '0;
    hit_state = '0;
    for (int way = 0; way < WAY_COUNT; way++) begin
      snoop_hit_ways[way] = (state_q[snoop_set][way] != MESI_I) &&
          (side_tags[way] == snoop_tag);
      if (snoop_hit_ways[way]) begin
        hit_way |= way[WAY_INDEX_WIDTH-1:0];
        hit_state |= state_q[snoop_set][way];
      end
    end
    snoop_hit = snoop_compare_q && (|snoop_hit_ways);
    snoop_hit_way = hit_way;
    snoop_hit_state = snoop_hit ? mesi_e'(hit_state) : MESI_I;
  end

  assign snoop_new_state   = (coh_dc_snoop_i.op == SNOOP_INV) ? MESI_I : MESI_S;
  assign snoop_state_write = snoop_hit;

  // Advance the snoop: set read, compare and state write, then one data read per beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_slot_q <= 1'b0;
      snoop_compare_q <= 1'b0;
      snoop_read_q <= 1'b0;
      snoop_second_q <= 1'b0;
      snoop_result_valid_q <= 1'b0;
    end else begin
      snoop_slot_q <= snoop_slot_d;
      snoop_compare_q <= snoop_slot_q;
      snoop_read_q <= snoop_hit && (snoop_hit_state == MESI_M);
      snoop_second_q <= snoop_read_q;
      snoop_result_valid_q <= snoop_compare_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snoop_compare_q) begin
      snoop_state_q <= snoop_hit_state;
      snoop_way_q   <= snoop_hit_way;
    end
  end

  assign dc_coh_snoop_accept_o = snoop_slot_d;
  assign dc_coh_snoop_result_valid_o = snoop_result_valid_q;
  assign dc_coh_snoop_state_o = snoop_state_q;
  assign dc_coh_snoop_data_o = bank_read_data;

  // Report a line that leaves by eviction or by snoop invalidation. The two
  // never meet in one cycle, because a snoop keeps the line slot closed.
  logic snoop_inv_done;

  assign snoop_inv_done = snoop_result_valid_q && (snoop_state_q != MESI_I) &&
      (coh_dc_snoop_i.op == SNOOP_INV);
  assign dc_top_line_gone_valid_o = snoop_inv_done ||
      (evict_resp_valid_q && (evict_resp_q.state != MESI_I));
  assign dc_top_line_gone_o = snoop_inv_done ? coh_dc_snoop_i.line_addr :
      {side_tags[evict_resp_q.way], evict_set_q};
  assign dc_mshr_snoop_inv_valid_o = snoop_inv_done;
  assign dc_mshr_snoop_inv_line_o = coh_dc_snoop_i.line_addr;

  // Pick the one state write of this cycle
  always_comb begin
    state_write_valid = 1'b0;
    state_write_set   = agu_dc_drain_write_wb_i.set;
    state_write_way   = agu_dc_drain_write_wb_i.way;
    state_write_value = MESI_M;
    if (snoop_state_write) begin
      state_write_valid = 1'b1;
      state_write_set   = snoop_set;
      state_write_way   = snoop_hit_way;
      state_write_value = snoop_new_state;
    end else if (fill_tag_valid_q) begin
      state_write_valid = 1'b1;
      state_write_set   = fill_tag_q.set;
      state_write_way   = fill_tag_q.way;
      state_write_value = fill_tag_q.state;
    end else if (line_accept && (mshr_dc_line_i.op != LINE_FILL)) begin
      state_write_valid = 1'b1;
      state_write_set   = mshr_dc_line_i.set;
      state_write_way   = mshr_dc_line_i.way;
      state_write_value = (mshr_dc_line_i.op == LINE_EVICT) ? MESI_I : MESI_M;
    end else if (agu_dc_drain_write_valid_wb_i) begin
      state_write_valid = 1'b1;
    end else if (start_fire) begin
      state_write_valid = 1'b1;
      state_write_set   = sb_dc_drain_start_i.set;
      state_write_way   = sb_dc_drain_start_i.way;
    end
  end

  // Report every state write that takes a line out of its way or out of E or M
  // Only the drain's own write to M and an upgrade keep the line owned in its way. An eviction
  // is reported in the cycle of its response, from registers, because its request arrives late
  // from the victim choice, and no drain starts in that cycle.
  always_comb begin
    dc_way_drop_o = '0;
    if (snoop_state_write) begin
      dc_way_drop_o = '{valid: 1'b1, set: snoop_set, way: snoop_hit_way};
    end else if (fill_tag_valid_q) begin
      dc_way_drop_o = '{valid: 1'b1, set: fill_tag_q.set, way: fill_tag_q.way};
    end else if (evict_resp_valid_q) begin
      dc_way_drop_o = '{valid: 1'b1, set: evict_set_q, way: evict_resp_q.way};
    end
  end

  // Register the ways the granted loads read, and touch them in DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_touch_data_q <= '0;
    end else begin
      plru_touch_data_q <= load_grant_tag;
    end
  end

  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_touch
    always_ff @(posedge clk_i) begin
      if (load_grant_tag[pipe]) begin
        plru_set_data_q[pipe] <= agu_dc_bank_req_tag_i[pipe].set;
        plru_way_data_q[pipe] <= agu_dc_bank_req_tag_i[pipe].way;
      end
    end
  end

  rdl_dc_state u_state (
      .clk_i,
      .rst_ni,
      .state_write_valid_i(state_write_valid),
      .state_write_set_i(state_write_set),
      .state_write_way_i(state_write_way),
      .state_write_value_i(state_write_value),
      .plru_touch_i(plru_touch_data_q),
      .plru_set_i(plru_set_data_q),
      .plru_way_i(plru_way_data_q),
      .state_o(state_q),
      .plru_o(plru_q)
  );

  // Bank port owners: line operation, drain write, then the pipes
  always_comb begin
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      bank_access[bank] = '0;
      if ((bank < BEAT_BANKS) ? snoop_read_q : snoop_second_q) begin
        bank_access[bank].valid = 1'b1;
        bank_access[bank].half  = snoop_way_q[HALF_BIT];
        bank_access[bank].addr  = bank_addr(snoop_set, snoop_way_q[HALF_BIT-1:0]);
      end else if (line_bank_access) begin
        bank_access[bank].valid = 1'b1;
        bank_access[bank].write = (mshr_dc_line_i.op == LINE_FILL);
        bank_access[bank].half  = mshr_dc_line_i.way[HALF_BIT];
        bank_access[bank].addr  = bank_addr(mshr_dc_line_i.set, mshr_dc_line_i.way[HALF_BIT-1:0]);
        bank_access[bank].wdata = mshr_dc_line_i.data[bank*XLEN+:XLEN];
      end else if (agu_dc_drain_write_valid_wb_i && agu_dc_drain_write_wb_i.banks[bank]) begin
        bank_access[bank].valid = 1'b1;
        bank_access[bank].write = 1'b1;
        bank_access[bank].half = agu_dc_drain_write_wb_i.way[HALF_BIT];
        bank_access[bank].addr =
            bank_addr(agu_dc_drain_write_wb_i.set, agu_dc_drain_write_wb_i.way[HALF_BIT-1:0]);
        bank_access[bank].wdata = drain_merged_wb[bank];
      end else if (write_valid && write_banks[bank]) begin
        bank_access[bank].valid = 1'b1;
        bank_access[bank].write = 1'b1;
        bank_access[bank].half  = write_way[HALF_BIT];
        bank_access[bank].addr  = bank_addr(write_set, write_way[HALF_BIT-1:0]);
        bank_access[bank].wdata = drain_merged_wb[bank];
      end else if (read_grant && read_banks[bank]) begin
        bank_access[bank].valid = 1'b1;
        bank_access[bank].write = read_full_banks[bank];
        bank_access[bank].half  = read_way[HALF_BIT];
        bank_access[bank].addr  = bank_addr(read_set, read_way[HALF_BIT-1:0]);
        bank_access[bank].wdata = read_data[bank*XLEN+:XLEN];
      end else begin
        for (int pipe = PIPE_COUNT - 1; pipe >= 0; pipe--) begin
          if (bank_grant_tag[pipe] && agu_dc_bank_req_tag_i[pipe].banks[bank]) begin
            bank_access[bank].valid = 1'b1;
            bank_access[bank].half = agu_dc_bank_req_tag_i[pipe].way[HALF_BIT];
            bank_access[bank].addr = bank_addr(agu_dc_bank_req_tag_i[pipe].set,
                                               agu_dc_bank_req_tag_i[pipe].way[HALF_BIT-1:0]);
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANK_COUNT; bank++) begin : g_bank
    rdl_dc_bank #(
        .WORD_ADDR_WIDTH(BANK_ADDR_WIDTH)
    ) u_bank (
        .clk_i(clk_i),
        .access_valid_i(bank_access[bank].valid),
        .access_write_i(bank_access[bank].write),
        .access_half_i(bank_access[bank].half),
        .access_addr_i(bank_access[bank].addr),
        .access_wdata_i(bank_access[bank].wdata),
        .read_data_o(bank_read_data[bank])
    );
  end

  // Select the bank each load read
  for (genvar pipe = 0; pipe < PIPE_COUNT; pipe++) begin : g_data
    logic [BANK_INDEX_WIDTH-1:0] load_bank_tag;

    always_comb begin
      load_bank_tag = '0;
      for (int bank = 0; bank < BANK_COUNT; bank++) begin
        if (agu_dc_bank_req_tag_i[pipe].banks[bank]) begin
          load_bank_tag |= BANK_INDEX_WIDTH'(bank);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_grant_tag[pipe]) begin
        data_bank_data_q[pipe] <= load_bank_tag;
      end
    end

    assign dc_agu_read_data_o[pipe] = bank_read_data[data_bank_data_q[pipe]];
  end

  // Ways with a drain between its lookup and its write cannot be victims
  always_comb begin
    victim_exclude = mshr_dc_victim_exclude_i;
    for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin
      if (agu_dc_bank_req_valid_tag_i[pipe] && agu_dc_bank_req_tag_i[pipe].drain &&
          (agu_dc_bank_req_tag_i[pipe].set == mshr_dc_victim_set_i)) begin
        victim_exclude[agu_dc_bank_req_tag_i[pipe].way] = 1'b1;
      end
    end
    if (drain_valid_data_q && (drain_data_q.set == mshr_dc_victim_set_i)) begin
      victim_exclude[drain_data_q.way] = 1'b1;
    end
    if (drain_valid_wb_q && (drain_wb_q.set == mshr_dc_victim_set_i)) begin
      victim_exclude[drain_wb_q.way] = 1'b1;
    end
    if (sb_dc_head_way_i.valid && (sb_dc_head_way_i.set == mshr_dc_victim_set_i)) begin
      victim_exclude[sb_dc_head_way_i.way] = 1'b1;
    end
    if (read_valid && (read_set == mshr_dc_victim_set_i)) begin
      victim_exclude[read_way] = 1'b1;
    end
    if (write_valid && (write_set == mshr_dc_victim_set_i)) begin
      victim_exclude[write_way] = 1'b1;
    end
    victim_exclude |= pin_exclude;
  end

  // Fill pins
  rdl_dc_pin u_pin (
      .clk_i,
      .rst_ni,
      .fill_valid_i(fill_tag_valid_q),
      .fill_set_i(fill_tag_q.set),
      .fill_way_i(fill_tag_q.way),
      .mshr_dc_victim_set_i,
      .pin_exclude_o(pin_exclude),
      .snoop_set_i(snoop_set),
      .dc_coh_snoop_pinned_o
  );

  rdl_dc_victim u_victim (
      .set_state_i(state_q[mshr_dc_victim_set_i]),
      .plru_i(plru_q[mshr_dc_victim_set_i]),
      .exclude_i(victim_exclude),
      .victim_valid_o(dc_mshr_victim_valid_o),
      .victim_way_o(dc_mshr_victim_way_o),
      .victim_state_o(dc_mshr_victim_state_o)
  );

endmodule
