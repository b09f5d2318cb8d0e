// Ronda-LSU shared definitions

package rdl_pkg;

  // Core widths
  localparam int unsigned XLEN = 64;
  localparam int unsigned ADDR_WIDTH = 48;
  localparam int unsigned PADDR_WIDTH = 40;
  localparam int unsigned ROB_TAG_WIDTH = 7;
  localparam int unsigned OFFSET_WIDTH = 12;
  localparam int unsigned CAUSE_WIDTH = 4;
  localparam int unsigned DISPATCH_WIDTH = 2;
  localparam int unsigned RETIRE_WIDTH = 2;
  // Pipes 0 and 1 take every address, pipe 2 plain loads only
  localparam int unsigned PIPE_COUNT = 3;
  localparam int unsigned ADDR_PIPE_COUNT = 2;
  localparam int unsigned LOAD_PIPE = 2;

  // Queues
`ifdef RDL_FORMAL_SMALL
  // Four-entry queues, used by the formal proofs only
  localparam int unsigned LQ_DEPTH = 4;
  localparam int unsigned LQ_INDEX_WIDTH = 2;
  localparam int unsigned SQ_DEPTH = 4;
  localparam int unsigned SQ_INDEX_WIDTH = 2;
  localparam int unsigned QUEUE_PTR_WIDTH = 3;
`else
  localparam int unsigned LQ_DEPTH = 32;
  localparam int unsigned LQ_INDEX_WIDTH = 5;
  localparam int unsigned SQ_DEPTH = 24;
  localparam int unsigned SQ_INDEX_WIDTH = 5;
  localparam int unsigned QUEUE_PTR_WIDTH = 6;
`endif
  localparam int unsigned SB_DEPTH = 4;
  localparam int unsigned SB_INDEX_WIDTH = 2;
  localparam int unsigned MSHR_COUNT = 8;
  localparam int unsigned MSHR_ID_WIDTH = 3;
  localparam int unsigned VICTIM_COUNT = 2;
  localparam int unsigned VICTIM_ID_WIDTH = 1;
  localparam int unsigned SIDE_TABLE_DEPTH = 2;
  localparam int unsigned WAIT_ID_WIDTH = 6;

  // Cache geometry
  localparam int unsigned DW_BYTES = 8;
  localparam int unsigned DW_OFFSET_WIDTH = 3;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_WIDTH = 6;
  localparam int unsigned LINE_WIDTH = 512;
  localparam int unsigned BANK_COUNT = 8;
  localparam int unsigned BANK_INDEX_WIDTH = 3;
  localparam int unsigned SET_COUNT = 64;
  localparam int unsigned SET_INDEX_WIDTH = 6;
  localparam int unsigned WAY_COUNT = 8;
  localparam int unsigned WAY_INDEX_WIDTH = 3;
  localparam int unsigned PLRU_WIDTH = WAY_COUNT - 1;
  localparam int unsigned PAGE_OFFSET_WIDTH = 12;
  localparam int unsigned TAG_WIDTH = PADDR_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int unsigned LINE_ADDR_WIDTH = PADDR_WIDTH - LINE_OFFSET_WIDTH;
  localparam int unsigned DW_ADDR_WIDTH = PADDR_WIDTH - DW_OFFSET_WIDTH;

  // Cluster channels
  localparam int unsigned BEAT_WIDTH = 256;
  localparam int unsigned BEAT_COUNT = 2;
  localparam int unsigned TXN_ID_WIDTH = 4;

  // Predictor
  localparam int unsigned MDP_INDEX_WIDTH = 12;
  localparam int unsigned COLOR_WIDTH = 2;

  // Translation
  localparam int unsigned ASID_WIDTH = 16;
  localparam int unsigned VPN_WIDTH = 36;
  localparam int unsigned PPN_WIDTH = PADDR_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int unsigned TLB_ENTRIES = 32;
  localparam int unsigned PMP_ENTRIES = 16;
  localparam int unsigned CSR_ADDR_WIDTH = 12;

  // Basic types
  typedef logic [ROB_TAG_WIDTH-1:0] rob_tag_t;
  typedef logic [ADDR_WIDTH-1:0] addr_t;
  typedef logic [PADDR_WIDTH-1:0] paddr_t;
  typedef logic [LINE_ADDR_WIDTH-1:0] line_addr_t;
  typedef logic [XLEN-1:0] data_t;
  typedef logic [DW_BYTES-1:0] byte_mask_t;
  typedef logic [LINE_WIDTH-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [MDP_INDEX_WIDTH-1:0] mdp_index_t;
  typedef logic [COLOR_WIDTH-1:0] color_t;
  typedef logic [MSHR_ID_WIDTH-1:0] mshr_id_t;
  typedef logic [SB_INDEX_WIDTH-1:0] sb_index_t;
  typedef logic [SET_INDEX_WIDTH-1:0] set_index_t;
  typedef logic [WAY_INDEX_WIDTH-1:0] way_index_t;
  typedef logic [TAG_WIDTH-1:0] cache_tag_t;
  typedef logic [TXN_ID_WIDTH-1:0] txn_id_t;

  // Queue pointers carry a wrap bit above the index
  typedef struct packed {
    logic wrap;
    logic [LQ_INDEX_WIDTH-1:0] index;
  } lq_ptr_t;

  typedef struct packed {
    logic wrap;
    logic [SQ_INDEX_WIDTH-1:0] index;
  } sq_ptr_t;

  // Memory operations
  typedef enum logic [2:0] {
    MEM_LOAD   = 3'd0,
    MEM_STORE  = 3'd1,
    MEM_LR     = 3'd2,
    MEM_SC     = 3'd3,
    MEM_AMO    = 3'd4,
    MEM_FENCE  = 3'd5,
    MEM_SFENCE = 3'd6
  } mem_op_e;

  typedef enum logic [1:0] {
    SIZE_BYTE   = 2'd0,
    SIZE_HALF   = 2'd1,
    SIZE_WORD   = 2'd2,
    SIZE_DOUBLE = 2'd3
  } mem_size_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  // Fence set bits, as in the FENCE encoding
  localparam int unsigned FENCE_W = 0;
  localparam int unsigned FENCE_R = 1;
  localparam int unsigned FENCE_O = 2;
  localparam int unsigned FENCE_I = 3;

  // FENCE.TSO rides in the amo field of a FENCE
  localparam logic [3:0] FENCE_MODE_TSO = 4'd1;

  // SFENCE.VMA operand flags in fence_pred
  localparam int unsigned SFENCE_RS1_GIVEN = 0;
  localparam int unsigned SFENCE_RS2_GIVEN = 1;

  typedef struct packed {
    mem_op_e op;
    mem_size_e size;
    logic is_unsigned;
    amo_op_e amo;
    logic aq;
    logic rl;
    logic [3:0] fence_pred;
    logic [3:0] fence_succ;
  } mem_opcode_t;

  typedef enum logic [CAUSE_WIDTH-1:0] {
    CAUSE_LOAD_MISALIGNED  = 4'd4,
    CAUSE_LOAD_ACCESS      = 4'd5,
    CAUSE_STORE_MISALIGNED = 4'd6,
    CAUSE_STORE_ACCESS     = 4'd7,
    CAUSE_LOAD_PAGE        = 4'd13,
    CAUSE_STORE_PAGE       = 4'd15
  } exc_cause_e;

  // Core ports
  typedef struct packed {
    rob_tag_t rob_tag;
    logic [XLEN-1:0] pc;
    mem_opcode_t opcode;
  } dispatch_op_t;

  typedef enum logic {
    QUEUE_LQ = 1'b0,
    QUEUE_SQ = 1'b1
  } queue_e;

  typedef struct packed {
    queue_e target;
    logic [QUEUE_PTR_WIDTH-1:0] index;
    data_t base;
    logic [OFFSET_WIDTH-1:0] offset;
  } addr_issue_t;

  typedef struct packed {
    sq_ptr_t index;
    data_t   data;
  } data_issue_t;

  typedef struct packed {
    rob_tag_t rob_tag;
    logic exception;
    exc_cause_e cause;
    data_t data;
  } writeback_t;

  typedef struct packed {
    logic lq_valid;
    lq_ptr_t lq_index;
    logic sq_valid;
    sq_ptr_t sq_index;
  } retire_op_t;

  typedef struct packed {
    lq_ptr_t ready_index;
    logic replay_valid;
    lq_ptr_t replay_index;
    rob_tag_t replay_rob_tag;
  } retire_status_t;

  typedef struct packed {
    lq_ptr_t lq_index;
    sq_ptr_t sq_index;
  } flush_t;

  typedef enum logic [1:0] {
    PRIV_USER       = 2'd0,
    PRIV_SUPERVISOR = 2'd1,
    PRIV_MACHINE    = 2'd3
  } priv_e;

  typedef enum logic [3:0] {
    SATP_BARE = 4'd0,
    SATP_SV39 = 4'd8,
    SATP_SV48 = 4'd9
  } satp_mode_e;

  typedef struct packed {
    priv_e priv;
    satp_mode_e mode;
    logic [ASID_WIDTH-1:0] asid;
    logic sum;
    logic mxr;
  } xlate_ctx_t;

  typedef struct packed {
    logic write;
    logic [CSR_ADDR_WIDTH-1:0] addr;
    data_t wdata;
  } csr_req_t;

  typedef struct packed {
    logic  error;
    data_t rdata;
  } csr_resp_t;

  // LSU-owned CSR addresses
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_PMPCFG0 = 12'h3A0;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_PMPCFG2 = 12'h3A2;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_PMPADDR0 = 12'h3B0;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_MDPCTL = 12'h7C0;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_MDPMON = 12'h7C1;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_LSUCTL = 12'h7C2;

  // rdl_lsuctl fields
  localparam int unsigned LSUCTL_LOAD_PIPE_BIT = 0;

  typedef enum logic [1:0] {
    MDP_CONSERVATIVE = 2'd0,
    MDP_BASIC        = 2'd1,
    MDP_AGGRESSIVE   = 2'd2
  } mdp_mode_e;

  typedef struct packed {
    logic [VPN_WIDTH-1:0] vpn;
    logic is_store;
  } walk_req_t;

  typedef struct packed {
    data_t pte;
    logic [1:0] level;
    logic page_fault;
    logic access_fault;
  } walk_resp_t;

  // Cluster channels
  typedef enum logic [1:0] {
    REQ_GET_S = 2'd0,
    REQ_GET_M = 2'd1,
    REQ_PUT_M = 2'd2
  } cluster_req_op_e;

  typedef struct packed {
    cluster_req_op_e op;
    logic holds_shared;
    txn_id_t txn_id;
    line_addr_t line_addr;
    logic beat;
    logic [BEAT_WIDTH-1:0] data;
  } cluster_req_t;

  typedef enum logic [2:0] {
    RESP_GRANT_S       = 3'd0,
    RESP_GRANT_E       = 3'd1,
    RESP_GRANT_M       = 3'd2,
    RESP_GRANT_M_CLEAN = 3'd3,
    RESP_PUT_ACK       = 3'd4
  } cluster_resp_op_e;

  typedef struct packed {
    cluster_resp_op_e op;
    txn_id_t txn_id;
    logic beat;
    logic [BEAT_WIDTH-1:0] data;
  } cluster_resp_t;

  typedef enum logic {
    SNOOP_INV    = 1'b0,
    SNOOP_SHARED = 1'b1
  } cluster_snoop_op_e;

  typedef struct packed {
    cluster_snoop_op_e op;
    line_addr_t line_addr;
  } cluster_snoop_t;

  typedef enum logic [1:0] {
    SRESP_SNOOP_ACK      = 2'd0,
    SRESP_SNOOP_ACK_DATA = 2'd1,
    SRESP_GRANT_ACK      = 2'd2
  } cluster_sresp_op_e;

  typedef struct packed {
    cluster_sresp_op_e op;
    txn_id_t txn_id;
    line_addr_t line_addr;
    logic beat;
    logic [BEAT_WIDTH-1:0] data;
  } cluster_sresp_t;

  // Transaction ids: MSHRs first, then victim entries
  localparam int unsigned TXN_VICTIM_BASE = MSHR_COUNT;

  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  // Queue entry fields seen by the pipes
  typedef struct packed {
    rob_tag_t rob_tag;
    mem_opcode_t opcode;
    sq_ptr_t sq_boundary;
    mdp_index_t mdp_index;
  } lq_info_t;

  typedef struct packed {
    rob_tag_t rob_tag;
    mem_opcode_t opcode;
    mdp_index_t mdp_index;
  } sq_info_t;

  // One part of a split load: replayed alone, or performed alone while the other part waits
  typedef struct packed {
    logic valid;
    logic second;
  } lq_part_t;

  typedef struct packed {
    lq_ptr_t index;
    lq_info_t info;
    addr_t addr;
    logic addr_fault;
    logic translated;
    lq_part_t part;
  } lq_issue_t;

  typedef struct packed {
    sq_ptr_t index;
    sq_info_t info;
    addr_t addr;
    logic addr_fault;
    logic translated;
  } sq_issue_t;

  // Predictor color of a queue entry, invalid until the read returns
  typedef struct packed {
    logic   valid;
    color_t color;
  } entry_color_t;

  // Parked fresh operand: its VA is kept in the entry
  typedef struct packed {
    logic [QUEUE_PTR_WIDTH-1:0] index;
    addr_t addr;
    logic addr_fault;
  } park_t;

  // Events a load or store can wait on
  typedef enum logic [3:0] {
    WAIT_NONE       = 4'd0,
    WAIT_RETRY      = 4'd1,
    WAIT_FILL       = 4'd2,
    WAIT_STORE_DATA = 4'd3,
    WAIT_SQ_LEAVE   = 4'd4,
    WAIT_SB_DRAIN   = 4'd5,
    WAIT_WALK       = 4'd6,
    WAIT_MSHR_FREE  = 4'd7,
    WAIT_SIDE_TABLE = 4'd8,
    WAIT_ELIGIBLE   = 4'd9
  } wait_event_e;

  typedef struct packed {
    wait_event_e kind;
    logic [WAIT_ID_WIDTH-1:0] id;
  } wait_t;

  // Load result at WB
  typedef struct packed {
    lq_ptr_t index;
    logic performed;
    logic exception;
    wait_t wait_on;
    addr_t addr;
    logic translated;
    byte_mask_t byte_mask;
    data_t lanes;
    logic [PPN_WIDTH-1:0] second_ppn;
    logic marked;
    color_t issue_color;
    logic ordered;
    lq_part_t part;
  } lq_result_t;

  // Store address result at WB
  typedef struct packed {
    sq_ptr_t index;
    logic done;
    logic exception;
    wait_t wait_on;
    addr_t addr;
    logic translated;
    byte_mask_t byte_mask;
    logic [PPN_WIDTH-1:0] second_ppn;
  } sq_result_t;

  // Forwarding lookup, TAG stage
  typedef struct packed {
    sq_ptr_t sq_boundary;
    paddr_t paddr;
    byte_mask_t byte_mask;
  } fwd_req_t;

  // Forwarding answer, DATA stage
  typedef struct packed {
    logic  overlap;
    logic  hit;
    wait_t wait_on;
    data_t lanes;
  } fwd_resp_t;

  // Cache lookup answer, TAG stage
  typedef struct packed {
    logic hit;
    way_index_t way;
    mesi_e state;
  } dc_lookup_t;

  // Bank request, TAG stage. The request loses a shared bank to every pipe whose yield bit is set,
  // which the AGU decides in AG by the LQ ages of the loads, so the oldest load is never held back.
  typedef struct packed {
    logic [BANK_COUNT-1:0] banks;
    set_index_t set;
    way_index_t way;
    logic drain;
    logic [PIPE_COUNT-1:0] yields;
  } dc_bank_req_t;

  // Drain write, WB stage
  typedef struct packed {
    set_index_t set;
    way_index_t way;
    logic [BANK_COUNT-1:0] banks;
  } dc_drain_write_t;

  // Way of a line held in E or M, recorded by a store that hit it in TAG
  typedef struct packed {
    logic known;
    way_index_t way;
  } store_way_t;

  // Line that left its way or lost E or M, reported by the cache in the cycle its state changes
  typedef struct packed {
    logic valid;
    set_index_t set;
    way_index_t way;
  } dc_way_drop_t;

  // Drain start beside the pipes, store buffer to the bank arbiter
  typedef struct packed {
    set_index_t set;
    way_index_t way;
    logic [BANK_COUNT-1:0] full_banks;
    logic [BANK_COUNT-1:0] partial_banks;
    logic reserve;
    logic fresh;
  } dc_drain_start_t;

  // Store buffer drain request, AG stage
  typedef struct packed {
    sb_index_t index;
    line_addr_t line_addr;
    logic [BANK_COUNT-1:0] banks;
  } sb_drain_req_t;

  // Drain outcome, WB stage
  typedef struct packed {
    sb_index_t index;
    logic done;
    wait_t wait_on;
  } sb_drain_result_t;

  // Committed store from the SQ to the store buffer
  typedef struct packed {
    logic [DW_ADDR_WIDTH-1:0] dw_addr;
    byte_mask_t byte_mask;
    data_t lanes;
    store_way_t way;
  } sb_commit_t;

  // Committed LR, SC, AMO, FENCE or SFENCE.VMA, taken by the store buffer at its commit
  typedef struct packed {
    rob_tag_t rob_tag;
    mem_opcode_t opcode;
    sq_ptr_t sq_index;
    mdp_index_t mdp_index;
    addr_t addr;
    data_t data;
  } sb_barrier_t;

  // Atomic performed at the store buffer head, checked like a staged store before its writeback
  typedef struct packed {
    sq_ptr_t sq_index;
    logic [DW_ADDR_WIDTH-1:0] dw_addr;
    byte_mask_t byte_mask;
    data_t lanes;
    mdp_index_t mdp_index;
  } atomic_check_t;

  // SFENCE.VMA request to the TLB, after the store buffer has drained
  typedef struct packed {
    logic vaddr_given;
    logic asid_given;
    logic [VPN_WIDTH-1:0] vpn;
    logic [ASID_WIDTH-1:0] asid;
  } sfence_req_t;

  // Miss request, DATA stage
  typedef struct packed {
    line_addr_t line_addr;
    logic want_m;
    logic holds_shared;
    way_index_t shared_way;
  } mshr_req_t;

  typedef struct packed {
    logic accepted;
    mshr_id_t id;
  } mshr_resp_t;

  // Line operations from the MSHRs to the cache
  typedef enum logic [1:0] {
    LINE_EVICT   = 2'd0,
    LINE_FILL    = 2'd1,
    LINE_UPGRADE = 2'd2
  } line_op_e;

  typedef struct packed {
    line_op_e op;
    set_index_t set;
    way_index_t way;
    cache_tag_t tag;
    mesi_e state;
    line_data_t data;
  } dc_line_req_t;

  typedef struct packed {
    cache_tag_t tag;
    mesi_e state;
    line_data_t data;
  } dc_line_resp_t;

  // Pointer helpers
  // A pointer one full lap behind another counts as older, so a full queue still orders its head
  // before the tail.
  function automatic logic lq_ptr_older(lq_ptr_t a, lq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.index < b.index) : (a.index >= b.index);
  endfunction

  function automatic logic sq_ptr_older(sq_ptr_t a, sq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.index < b.index) : (a.index >= b.index);
  endfunction

  function automatic lq_ptr_t lq_ptr_add(lq_ptr_t ptr, logic [LQ_INDEX_WIDTH:0] count);
    logic [LQ_INDEX_WIDTH+1:0] sum;
    sum = {2'b00, ptr.index} + {1'b0, count};
    if (sum >= (LQ_INDEX_WIDTH + 2)'(LQ_DEPTH)) begin
      return '{wrap: ~ptr.wrap, index: LQ_INDEX_WIDTH'(sum - (LQ_INDEX_WIDTH + 2)'(LQ_DEPTH))};
    end
    return '{wrap: ptr.wrap, index: LQ_INDEX_WIDTH'(sum)};
  endfunction

  function automatic sq_ptr_t sq_ptr_add(sq_ptr_t ptr, logic [SQ_INDEX_WIDTH:0] count);
    logic [SQ_INDEX_WIDTH+1:0] sum;
    sum = {2'b00, ptr.index} + {1'b0, count};
    if (sum >= (SQ_INDEX_WIDTH + 2)'(SQ_DEPTH)) begin
      return '{wrap: ~ptr.wrap, index: SQ_INDEX_WIDTH'(sum - (SQ_INDEX_WIDTH + 2)'(SQ_DEPTH))};
    end
    return '{wrap: ptr.wrap, index: SQ_INDEX_WIDTH'(sum)};
  endfunction

  // Entries in use between a head and a tail
  function automatic logic [LQ_INDEX_WIDTH:0] lq_ptr_distance(lq_ptr_t head, lq_ptr_t tail);
    if (head.wrap == tail.wrap) begin
      return {1'b0, tail.index} - {1'b0, head.index};
    end
    return (LQ_INDEX_WIDTH + 1)'(LQ_DEPTH) - {1'b0, head.index} + {1'b0, tail.index};
  endfunction

  function automatic logic [SQ_INDEX_WIDTH:0] sq_ptr_distance(sq_ptr_t head, sq_ptr_t tail);
    if (head.wrap == tail.wrap) begin
      return {1'b0, tail.index} - {1'b0, head.index};
    end
    return (SQ_INDEX_WIDTH + 1)'(SQ_DEPTH) - {1'b0, head.index} + {1'b0, tail.index};
  endfunction

  // Byte lanes of an access inside one doubleword
  function automatic byte_mask_t size_byte_mask(mem_size_e size,
                                                logic [DW_OFFSET_WIDTH-1:0] offset);
    byte_mask_t base_mask;
    case (size)
      SIZE_BYTE: base_mask = 8'b0000_0001;
      SIZE_HALF: base_mask = 8'b0000_0011;
      SIZE_WORD: base_mask = 8'b0000_1111;
      default:   base_mask = 8'b1111_1111;
    endcase
    return base_mask << offset;
  endfunction

  // Lanes of the second part of a split access, wrapped round to lane 0
  function automatic byte_mask_t split_second_mask(mem_size_e size,
                                                   logic [DW_OFFSET_WIDTH-1:0] offset);
    return byte_mask_t'(({{DW_BYTES{1'b0}}, size_byte_mask(size, '0)} << offset) >> DW_BYTES);
  endfunction

  // Access stays inside one doubleword
  function automatic logic size_fits_dw(mem_size_e size, logic [DW_OFFSET_WIDTH-1:0] offset);
    logic [DW_OFFSET_WIDTH:0] last_byte;
    last_byte = {1'b0, offset} + ((DW_OFFSET_WIDTH + 1)'(1) << size) - (DW_OFFSET_WIDTH + 1)'(1);
    return ~last_byte[DW_OFFSET_WIDTH];
  endfunction

  // Fold a PC into the predictor index
  function automatic mdp_index_t pc_mdp_index(logic [XLEN-1:0] pc);
    return pc[MDP_INDEX_WIDTH:1] ^ pc[2*MDP_INDEX_WIDTH:MDP_INDEX_WIDTH+1];
  endfunction

endpackage
