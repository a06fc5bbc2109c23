// Flagler-LSU shared definitions

package flg_pkg;

  // Architectural widths
  localparam int XLEN = 64;
  localparam int VA_WIDTH = 64;
  localparam int PA_WIDTH = 56;
  localparam int PAGE_OFFSET_WIDTH = 12;
  localparam int VPN_WIDTH = VA_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int PPN_WIDTH = PA_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int ASID_WIDTH = 16;
  localparam int OFFSET_IMM_WIDTH = 12;

  // Core interface widths
  localparam int ROB_ID_WIDTH = 8;
  localparam int DEST_WIDTH = 8;
  localparam int DISPATCH_WIDTH = 3;
  localparam int COMMIT_COUNT_WIDTH = 2;
  localparam int LOAD_PIPES = 2;
  localparam int CAUSE_WIDTH = 5;

  // Memory operation encoding
  localparam int KIND_WIDTH = 3;
  localparam int SIZE_WIDTH = 2;
  localparam int AMO_OP_WIDTH = 4;
  localparam int FENCE_SET_WIDTH = 4;

  typedef enum logic [KIND_WIDTH-1:0] {
    KIND_LOAD    = 3'd0,
    KIND_STORE   = 3'd1,
    KIND_LR      = 3'd2,
    KIND_SC      = 3'd3,
    KIND_AMO     = 3'd4,
    KIND_FENCE   = 3'd5,
    KIND_FENCE_I = 3'd6,
    KIND_SFENCE  = 3'd7
  } mem_kind_e;

  typedef enum logic [SIZE_WIDTH-1:0] {
    SIZE_BYTE   = 2'd0,
    SIZE_HALF   = 2'd1,
    SIZE_WORD   = 2'd2,
    SIZE_DOUBLE = 2'd3
  } mem_size_e;

  typedef enum logic [AMO_OP_WIDTH-1:0] {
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

  // Fence set bits (predecessor and successor): I, O, R, W
  localparam int FENCE_BIT_W = 0;
  localparam int FENCE_BIT_R = 1;
  localparam int FENCE_BIT_O = 2;
  localparam int FENCE_BIT_I = 3;

  // Exception causes
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_LOAD_MISALIGNED = 5'd4;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_LOAD_ACCESS = 5'd5;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_STORE_MISALIGNED = 5'd6;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_STORE_ACCESS = 5'd7;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_LOAD_PAGE_FAULT = 5'd13;
  localparam logic [CAUSE_WIDTH-1:0] CAUSE_STORE_PAGE_FAULT = 5'd15;

  // Privilege and translation
  localparam int PRIV_WIDTH = 2;
  localparam logic [PRIV_WIDTH-1:0] PRIV_U = 2'd0;
  localparam logic [PRIV_WIDTH-1:0] PRIV_S = 2'd1;
  localparam logic [PRIV_WIDTH-1:0] PRIV_M = 2'd3;

  localparam int SATP_MODE_WIDTH = 4;
  localparam logic [SATP_MODE_WIDTH-1:0] SATP_MODE_BARE = 4'd0;
  localparam logic [SATP_MODE_WIDTH-1:0] SATP_MODE_SV39 = 4'd8;
  localparam logic [SATP_MODE_WIDTH-1:0] SATP_MODE_SV48 = 4'd9;

  // Effective translation mode for the canonical check and the DTLB
  localparam int XLATE_WIDTH = 2;
  localparam logic [XLATE_WIDTH-1:0] XLATE_BARE = 2'd0;
  localparam logic [XLATE_WIDTH-1:0] XLATE_SV39 = 2'd1;
  localparam logic [XLATE_WIDTH-1:0] XLATE_SV48 = 2'd2;

  // Page sizes as returned by the L2 TLB (leaf level)
  localparam int PAGE_LEVEL_WIDTH = 2;
  localparam logic [PAGE_LEVEL_WIDTH-1:0] PAGE_4K = 2'd0;
  localparam logic [PAGE_LEVEL_WIDTH-1:0] PAGE_2M = 2'd1;
  localparam logic [PAGE_LEVEL_WIDTH-1:0] PAGE_1G = 2'd2;

  // PTE flag bits
  localparam int PTE_FLAGS_WIDTH = 8;
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;

  // DTLB
  localparam int DTLB_ENTRIES = 48;
  localparam int DTLB_MISSES = 4;
  localparam int DTLB_MISS_ID_WIDTH = 2;
  localparam int DTLB_PORTS = 3;

  // L1 data cache geometry
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFFSET_WIDTH = 6;
  localparam int L1_SETS = 128;
  localparam int SET_WIDTH = 7;
  localparam int DATA_BANKS = 8;
  localparam int BANK_WIDTH = 3;
  localparam int LANES_PER_BANK = 2;
  localparam int LANE_WIDTH = 32;
  localparam int WORD_WIDTH = 64;
  localparam int BYTES_PER_WORD = 8;
  localparam int PAGE_WORD_WIDTH = PAGE_OFFSET_WIDTH - $clog2(BYTES_PER_WORD);
  localparam int WORD_ADDR_WIDTH = PA_WIDTH - 3;
  localparam int PIPE_SEARCH_STAGES = 4;
  localparam int TAG_WIDTH = PA_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int LINE_ADDR_WIDTH = PA_WIDTH - LINE_OFFSET_WIDTH;
  localparam int TAG_SET_BANKS = 4;
  localparam int PARTIAL_TAG_WIDTH = 16;
  localparam int MAX_WAYS = 8;
  localparam int WAY_WIDTH = 3;

  // Miss handling and coherence
  localparam int MAX_MSHRS = 16;
  localparam int MSHR_ID_WIDTH = 4;
  localparam int WRITEBACK_ENTRIES = 8;
  localparam int BEAT_WIDTH = 256;
  localparam int BEAT_BYTES = 32;
  localparam int BEATS_PER_LINE = 2;
  localparam int COH_ID_WIDTH = 5;

  // Coherence transaction ids: MSHRs, then writeback entries, then the uncached slot
  localparam logic [COH_ID_WIDTH-1:0] COH_ID_WRITEBACK_BASE = 5'd16;
  localparam logic [COH_ID_WIDTH-1:0] COH_ID_UNCACHED = 5'd24;

  localparam int REQ_OPCODE_WIDTH = 3;
  typedef enum logic [REQ_OPCODE_WIDTH-1:0] {
    REQ_GET_S          = 3'd0,
    REQ_GET_M          = 3'd1,
    REQ_PUT_M          = 3'd2,
    REQ_UNCACHED_READ  = 3'd3,
    REQ_UNCACHED_WRITE = 3'd4
  } coh_req_opcode_e;

  localparam int RESP_OPCODE_WIDTH = 3;
  typedef enum logic [RESP_OPCODE_WIDTH-1:0] {
    RESP_DATA_S        = 3'd0,
    RESP_DATA_E        = 3'd1,
    RESP_DATA_M        = 3'd2,
    RESP_UPGRADE       = 3'd3,
    RESP_PUT_ACK       = 3'd4,
    RESP_UNCACHED_DATA = 3'd5,
    RESP_UNCACHED_ACK  = 3'd6
  } coh_resp_opcode_e;

  localparam int SNOOP_OPCODE_WIDTH = 1;
  typedef enum logic [SNOOP_OPCODE_WIDTH-1:0] {
    SNOOP_INVALIDATE = 1'b0,
    SNOOP_DOWNGRADE  = 1'b1
  } coh_snoop_opcode_e;

  localparam int SRESP_OPCODE_WIDTH = 2;
  typedef enum logic [SRESP_OPCODE_WIDTH-1:0] {
    SRESP_ACK       = 2'd0,
    SRESP_ACK_DATA  = 2'd1,
    SRESP_GRANT_ACK = 2'd2
  } coh_sresp_opcode_e;

  // L1 line state
  typedef enum logic [2:0] {
    LINE_INVALID   = 3'd0,
    LINE_SHARED    = 3'd1,
    LINE_EXCLUSIVE = 3'd2,
    LINE_MODIFIED  = 3'd3,
    LINE_FILLING   = 3'd4
  } line_state_e;

  // Dependence predictor sizes
  localparam int SSIT_ENTRIES = 2048;
  localparam int LFST_ENTRIES = 64;

  // Store sets
  localparam int SSIT_INDEX_WIDTH = 11;
  localparam int STORE_SET_WIDTH = 6;

  // Atomics: SC result on failure
  localparam logic [XLEN-1:0] SC_FAIL_CODE = 64'd1;

  // Atomics: cycles an atomic holds its line outside the lock-out window, once held in M
  localparam int ATOMIC_HOLD_BOUND = 12;

  // PMP
  localparam int PMP_ENTRIES = 16;
  localparam int PMP_CFG_R = 0;
  localparam int PMP_CFG_W = 1;
  localparam int PMP_CFG_X = 2;
  localparam int PMP_CFG_A_LSB = 3;
  localparam int PMP_CFG_L = 7;
  localparam logic [1:0] PMP_A_OFF = 2'd0;
  localparam logic [1:0] PMP_A_TOR = 2'd1;
  localparam logic [1:0] PMP_A_NA4 = 2'd2;
  localparam logic [1:0] PMP_A_NAPOT = 2'd3;

  // Physical memory attributes: region classes and the default map
  localparam int PMA_CLASS_WIDTH = 2;
  typedef enum logic [PMA_CLASS_WIDTH-1:0] {
    PMA_NONE         = 2'd0,
    PMA_MEMORY       = 2'd1,
    PMA_NONCACHEABLE = 2'd2,
    PMA_IO           = 2'd3
  } pma_class_e;

  localparam int PMA_REGIONS = 4;
  localparam logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_BASE_DEFAULT = {
    56'h0000_0000_4000_0000,
    56'h0000_0000_2000_0000,
    56'h0000_0000_1000_0000,
    56'h0000_0000_0000_0000
  };
  localparam logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_LIMIT_DEFAULT = {
    56'h0001_0000_0000_0000,
    56'h0000_0000_3000_0000,
    56'h0000_0000_2000_0000,
    56'h0000_0000_1000_0000
  };
  localparam logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS_DEFAULT = {
    PMA_MEMORY, PMA_NONCACHEABLE, PMA_IO, PMA_MEMORY
  };

  // Load outcome at the end of the pipe
  localparam int LOAD_OUTCOME_WIDTH = 4;
  typedef enum logic [LOAD_OUTCOME_WIDTH-1:0] {
    OUTCOME_DONE          = 4'd0,
    OUTCOME_FAULT         = 4'd1,
    OUTCOME_BANK_CONFLICT = 4'd2,
    OUTCOME_TLB_MISS      = 4'd3,
    OUTCOME_L1_MISS       = 4'd4,
    OUTCOME_NO_MSHR       = 4'd5,
    OUTCOME_FWD_WAIT      = 4'd7,
    OUTCOME_DEPENDENCE    = 4'd8,
    OUTCOME_SPLIT         = 4'd9,
    OUTCOME_CANCELLED     = 4'd10,
    OUTCOME_UNCACHED      = 4'd11,
    OUTCOME_ATOMIC        = 4'd12
  } load_outcome_e;

  // Control and PMP CSR addresses
  localparam int CSR_ADDR_WIDTH = 12;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_PMPCFG0 = 12'h3A0;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_PMPCFG2 = 12'h3A2;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_PMPADDR0 = 12'h3B0;
  localparam logic [CSR_ADDR_WIDTH-1:0] CSR_LSU_CTRL = 12'h7C0;

  // Control register fields
  localparam int CTRL_LOCKOUT_LSB = 0;
  localparam int CTRL_LOCKOUT_WIDTH = 8;
  localparam int CTRL_MDP_CLEAR_LSB = 8;
  localparam int CTRL_MDP_CLEAR_WIDTH = 8;
  localparam int CTRL_WAYPRED_ENABLE_BIT = 16;
  localparam int CTRL_MDP_ENABLE_BIT = 17;
  localparam logic [CTRL_LOCKOUT_WIDTH-1:0] CTRL_LOCKOUT_RESET = 8'd64;
  localparam logic [CTRL_MDP_CLEAR_WIDTH-1:0] CTRL_MDP_CLEAR_RESET = 8'd16;

  // Queue positions: wrap bit and index, with the index zero-extended to the widest queue
  localparam int QUEUE_INDEX_MAX_WIDTH = 7;

  // Order two queue positions, returning whether a is older than b. With the wrap bits
  // different an equal index is the head of a full queue against its tail, so it counts as older.
  function automatic logic queue_older(
      input logic a_wrap, input logic [QUEUE_INDEX_MAX_WIDTH-1:0] a_index, input logic b_wrap,
      input logic [QUEUE_INDEX_MAX_WIDTH-1:0] b_index);
    if (a_wrap == b_wrap) return a_index < b_index;
    return a_index >= b_index;
  endfunction

  // Positions of a queue with index_width index bits, zero-extended to the widest queue
  localparam int QUEUE_POS_MAX_WIDTH = QUEUE_INDEX_MAX_WIDTH + 1;

  function automatic logic position_older(input logic [QUEUE_POS_MAX_WIDTH-1:0] a,
                                          input logic [QUEUE_POS_MAX_WIDTH-1:0] b,
                                          input int index_width);
    logic [QUEUE_INDEX_MAX_WIDTH-1:0] index_mask;
    index_mask = QUEUE_INDEX_MAX_WIDTH'((1 << index_width) - 1);
    return queue_older(
        a[index_width],
        a[QUEUE_INDEX_MAX_WIDTH-1:0] & index_mask,
        b[index_width],
        b[QUEUE_INDEX_MAX_WIDTH-1:0] & index_mask
    );
  endfunction

  // A flush discards every position at or after its tail
  function automatic logic position_flushed(
      input logic flush, input logic [QUEUE_POS_MAX_WIDTH-1:0] tail,
      input logic [QUEUE_POS_MAX_WIDTH-1:0] pos, input int index_width);
    return flush && !position_older(pos, tail, index_width);
  endfunction

  // Invert the alias bit of an L1 set index, which is VA bit 12
  function automatic logic [SET_WIDTH-1:0] alias_set(input logic [SET_WIDTH-1:0] set,
                                                     input logic flip);
    return {set[SET_WIDTH-1] ^ flip, set[SET_WIDTH-2:0]};
  endfunction

  // Take the L1 set from VA[12:6], in the alias set when flip is set
  function automatic logic [SET_WIDTH-1:0] l1_set(input logic [VA_WIDTH-1:0] va, input logic flip);
    return alias_set(va[LINE_OFFSET_WIDTH+:SET_WIDTH], flip);
  endfunction

  // Way-predictor partial tag: XOR fold of the virtual address above the set index
  function automatic logic [PARTIAL_TAG_WIDTH-1:0] waypred_hash(input logic [VA_WIDTH-1:0] va);
    logic [63:0] upper;
    upper = {13'd0, va[VA_WIDTH-1:13]};
    return upper[15:0] ^ upper[31:16] ^ upper[47:32] ^ upper[63:48];
  endfunction

  // Load queue entry states and wait causes
  typedef enum logic [2:0] {
    ENTRY_FREE   = 3'd0,
    ENTRY_ISSUE  = 3'd1,
    ENTRY_PIPE   = 3'd2,
    ENTRY_WAIT   = 3'd3,
    ENTRY_READY  = 3'd4,
    ENTRY_DONE   = 3'd5,
    ENTRY_ATOMIC = 3'd6
  } entry_state_e;

  typedef enum logic [2:0] {
    WAIT_TLB      = 3'd0,
    WAIT_FILL     = 3'd1,
    WAIT_MSHR     = 3'd2,
    WAIT_HANDOVER = 3'd3,
    WAIT_STORE    = 3'd4,
    WAIT_UNCACHED = 3'd5
  } wait_cause_e;

  // Store buffer entry states
  typedef enum logic [2:0] {
    SB_PROBE         = 3'd0,
    SB_PROBING       = 3'd1,
    SB_GETM          = 3'd2,
    SB_WAIT_GRANT    = 3'd3,
    SB_OWNED         = 3'd4,
    SB_LOST          = 3'd5,
    SB_UNCACHED      = 3'd6,
    SB_UNCACHED_SENT = 3'd7
  } sb_state_e;

  // Replay bound
  localparam int REPLAY_STARVE_LIMIT = 8;

endpackage
