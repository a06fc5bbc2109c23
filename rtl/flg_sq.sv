// Store queue

module flg_sq
  import flg_pkg::*;
#(
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter int SB_ENTRIES = 16,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_BASE = PMA_BASE_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_LIMIT = PMA_LIMIT_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS = PMA_CLASS_DEFAULT,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqCountWidth = $clog2(SQ_ENTRIES + 1),
    localparam int SqPosWidth = SqIndexWidth + 1,
    localparam int LqPosWidth = LqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Dispatch
    output logic                                           dispatch_ready,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_valid,
    input  logic [DISPATCH_WIDTH-1:0][     KIND_WIDTH-1:0] dispatch_kind,
    input  logic [DISPATCH_WIDTH-1:0][   ROB_ID_WIDTH-1:0] dispatch_rob_id,
    input  logic [DISPATCH_WIDTH-1:0][     SIZE_WIDTH-1:0] dispatch_size,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_aq,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_rl,
    input  logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_pred,
    input  logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_succ,
    input  logic [DISPATCH_WIDTH-1:0]                      dispatch_fence_tso,
    output logic [    SqPosWidth-1:0]                      sq_tail,
    output logic [  SqCountWidth-1:0]                      sq_free_count,
    input  logic [    LqPosWidth-1:0]                      lq_tail,

    // Store-address issue
    input  logic                        sta_issue_valid,
    output logic                        sta_issue_ready,
    input  logic [    SqIndexWidth-1:0] sta_issue_sq_index,
    input  logic [            XLEN-1:0] sta_issue_base,
    input  logic [OFFSET_IMM_WIDTH-1:0] sta_issue_offset,

    // Store-data issue
    input  logic                    std_issue_valid,
    output logic                    std_issue_ready,
    input  logic [SqIndexWidth-1:0] std_issue_sq_index,
    input  logic [        XLEN-1:0] std_issue_data,

    // Completion
    output logic                    st_done_valid,
    output logic [SqIndexWidth-1:0] st_done_sq_index,
    output logic [ROB_ID_WIDTH-1:0] st_done_rob_id,
    output logic                    st_done_exception,
    output logic [ CAUSE_WIDTH-1:0] st_done_cause,
    output logic [        XLEN-1:0] st_done_tval,

    // Commit, flush and flush request
    input  logic [COMMIT_COUNT_WIDTH-1:0] commit_sq_count,
    input  logic [      ROB_ID_WIDTH-1:0] oldest_rob_id,
    input  logic                          flush_valid,
    input  logic [        SqPosWidth-1:0] flush_sq_tail,
    output logic                          flush_req_valid,
    output logic [      ROB_ID_WIDTH-1:0] flush_req_rob_id,
    output logic                          flush_req_younger_only,
    output logic                          nonspec_busy,

    input logic [XLATE_WIDTH-1:0] xlate_mode,

    flg_tlb_lookup_if.requester tlb,
    flg_pmp_if.check            pmp,
    flg_order_if.sq             order,
    flg_stlf_if.stlf            stlf0,
    flg_stlf_if.stlf            stlf1,
    flg_dc_store_if.store       dc,
    flg_sb_coh_if.sb            coh,
    flg_sfence_if.sq            sfence,
    flg_atomic_if.sq            atomic,
    flg_mdp_if.sq               mdp,
    flg_uncached_store_if.sb    uncached,

    output logic evt_store_error,
    output logic evt_sb_full_search,
    output logic evt_split
);

  localparam int LineBits = LINE_BYTES * 8;

  typedef enum logic [1:0] {
    SFENCE_IDLE,
    SFENCE_REQUEST,
    SFENCE_WAIT
  } sfence_state_e;

  function automatic logic [SqPosWidth-1:0] pos_add(input logic [SqPosWidth-1:0] pos,
                                                    input logic [1:0] count);
    logic [SqIndexWidth:0] index;
    index = {1'b0, pos[SqIndexWidth-1:0]} + (SqIndexWidth + 1)'(count);
    if (index >= (SqIndexWidth + 1)'(SQ_ENTRIES))
      return {~pos[SqIndexWidth], SqIndexWidth'(index - (SqIndexWidth + 1)'(SQ_ENTRIES))};
    return {pos[SqIndexWidth], index[SqIndexWidth-1:0]};
  endfunction

  function automatic logic [LqPosWidth-1:0] lq_pos_add(input logic [LqPosWidth-1:0] pos,
                                                       input logic [1:0] count);
    logic [LqIndexWidth:0] index;
    index = {1'b0, pos[LqIndexWidth-1:0]} + (LqIndexWidth + 1)'(count);
    if (index >= (LqIndexWidth + 1)'(LQ_ENTRIES))
      return {~pos[LqIndexWidth], LqIndexWidth'(index - (LqIndexWidth + 1)'(LQ_ENTRIES))};
    return {pos[LqIndexWidth], index[LqIndexWidth-1:0]};
  endfunction

  function automatic logic [SqCountWidth-1:0] occupancy(input logic [SqPosWidth-1:0] head,
                                                        input logic [SqPosWidth-1:0] tail);
    if (head[SqIndexWidth] == tail[SqIndexWidth])
      return SqCountWidth'(tail[SqIndexWidth-1:0]) - SqCountWidth'(head[SqIndexWidth-1:0]);
    return SqCountWidth'(SQ_ENTRIES) - SqCountWidth'(head[SqIndexWidth-1:0]) +
        SqCountWidth'(tail[SqIndexWidth-1:0]);
  endfunction

  function automatic logic takes_sq(input logic [KIND_WIDTH-1:0] kind);
    return kind == KIND_STORE || kind == KIND_SC || kind == KIND_AMO || kind == KIND_FENCE ||
        kind == KIND_FENCE_I || kind == KIND_SFENCE;
  endfunction

  function automatic logic writes_memory(input logic [KIND_WIDTH-1:0] kind);
    return kind == KIND_STORE || kind == KIND_SC || kind == KIND_AMO;
  endfunction

  function automatic logic takes_lq(input logic [KIND_WIDTH-1:0] kind);
    return kind == KIND_LOAD || kind == KIND_LR || kind == KIND_SC || kind == KIND_AMO;
  endfunction

  // Entries
  logic [  SQ_ENTRIES-1:0]                      entry_valid;
  logic [  SQ_ENTRIES-1:0]                      entry_wrap;
  logic [  SQ_ENTRIES-1:0][     KIND_WIDTH-1:0] entry_kind;
  logic [  SQ_ENTRIES-1:0][   ROB_ID_WIDTH-1:0] entry_rob_id;
  logic [  SQ_ENTRIES-1:0][     SIZE_WIDTH-1:0] entry_size;
  // The aq and rl bits need no action here, because atomics run only when oldest
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  SQ_ENTRIES-1:0]                      entry_aq;
  logic [  SQ_ENTRIES-1:0]                      entry_rl;
  logic [  SQ_ENTRIES-1:0][     LqPosWidth-1:0] entry_lq_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  SQ_ENTRIES-1:0][FENCE_SET_WIDTH-1:0] entry_pred;
  logic [  SQ_ENTRIES-1:0][FENCE_SET_WIDTH-1:0] entry_succ;
  logic [  SQ_ENTRIES-1:0]                      entry_tso;
  logic [  SQ_ENTRIES-1:0]                      entry_addr_valid;
  logic [  SQ_ENTRIES-1:0]                      entry_fault;
  logic [  SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word;
  logic [  SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask;
  logic [  SQ_ENTRIES-1:0][                2:0] entry_offset;
  logic [  SQ_ENTRIES-1:0]                      entry_va_bit;
  logic [  SQ_ENTRIES-1:0]                      entry_data_valid;
  logic [  SQ_ENTRIES-1:0][     WORD_WIDTH-1:0] entry_data;
  logic [  SQ_ENTRIES-1:0]                      entry_done;
  logic [  SQ_ENTRIES-1:0]                      entry_uncached;

  // Second part of a split store
  logic [  SQ_ENTRIES-1:0]                      entry_split;
  logic [  SQ_ENTRIES-1:0]                      entry_addr2_valid;
  logic [  SQ_ENTRIES-1:0][WORD_ADDR_WIDTH-1:0] entry_word2;
  logic [  SQ_ENTRIES-1:0][ BYTES_PER_WORD-1:0] entry_byte_mask2;
  logic [  SQ_ENTRIES-1:0]                      entry_va_bit2;

  logic [  SqPosWidth-1:0]                      head;
  logic [  SqPosWidth-1:0]                      tail;
  logic [  SqPosWidth-1:0]                      commit_pos;
  logic [SqIndexWidth-1:0]                      head_index;
  logic [  SqPosWidth-1:0]                      head_next;
  logic [  SqPosWidth-1:0]                      tail_next;
  logic [  SqPosWidth-1:0]                      commit_pos_next;
  logic                                         sq_drained;

  assign head_index = head[SqIndexWidth-1:0];

  // Place each dispatch slot
  logic [DISPATCH_WIDTH-1:0]                 slot_take;
  logic [DISPATCH_WIDTH-1:0][SqPosWidth-1:0] slot_pos;
  logic [DISPATCH_WIDTH-1:0][LqPosWidth-1:0] slot_lq_tail;
  logic [               1:0]                 alloc_count;

  always_comb begin
    logic [1:0] sq_before;
    logic [1:0] lq_before;
    sq_before = '0;
    lq_before = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      slot_take[slot] = dispatch_valid[slot] && dispatch_ready && !flush_valid &&
          takes_sq(dispatch_kind[slot]);
      slot_pos[slot] = pos_add(tail, sq_before);
      slot_lq_tail[slot] = lq_pos_add(lq_tail, lq_before);
      if (dispatch_valid[slot] && takes_sq(dispatch_kind[slot])) sq_before = sq_before + 1'b1;
      if (dispatch_valid[slot] && takes_lq(dispatch_kind[slot])) lq_before = lq_before + 1'b1;
    end
    alloc_count = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++)
    if (slot_take[slot]) alloc_count = alloc_count + 1'b1;
  end

  // Translate and resolve store addresses
  logic                       sta_block;
  logic                       resolve_valid;
  logic                       resolve_shown;
  logic [     SqPosWidth-1:0] resolve_pos;
  logic                       resolve_sfence;
  logic                       resolve_fault;
  logic [WORD_ADDR_WIDTH-1:0] resolve_word;
  logic [ BYTES_PER_WORD-1:0] resolve_byte_mask;
  logic                       ahead_valid;
  logic [     SqPosWidth-1:0] ahead_pos;
  logic [PAGE_WORD_WIDTH-1:0] ahead_page_word;
  logic [ BYTES_PER_WORD-1:0] ahead_byte_mask;
  logic [                2:0] resolve_offset;
  logic                       resolve_va_bit;
  logic                       resolve_split;
  logic                       resolve_second;
  logic                       sta_first_part_valid;
  logic                       resolve_uncached;
  logic                       sta_done_valid;
  logic [   SqIndexWidth-1:0] sta_done_index;
  logic                       sta_done_exception;
  logic [    CAUSE_WIDTH-1:0] sta_done_cause;
  logic [       VA_WIDTH-1:0] sta_done_tval;
  logic                       sta_busy;

  logic                       sta_issue_atomic;

  assign sta_issue_atomic = entry_kind[sta_issue_sq_index] == KIND_SC ||
      entry_kind[sta_issue_sq_index] == KIND_AMO;

  flg_sta_pipe #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .PMA_BASE  (PMA_BASE),
      .PMA_LIMIT (PMA_LIMIT),
      .PMA_CLASS (PMA_CLASS)
  ) u_sta_pipe (
      .clk               (clk),
      .rst               (rst),
      .issue_valid       (sta_issue_valid),
      .issue_ready       (sta_issue_ready),
      .issue_sq_index    (sta_issue_sq_index),
      .issue_base        (sta_issue_base),
      .issue_offset      (sta_issue_offset),
      .issue_block       (sta_block),
      .issue_entry_wrap  (entry_wrap[sta_issue_sq_index]),
      .issue_entry_size  (entry_size[sta_issue_sq_index]),
      .issue_entry_sfence(entry_kind[sta_issue_sq_index] == KIND_SFENCE),
      .issue_entry_reads (entry_kind[sta_issue_sq_index] == KIND_AMO),
      .issue_entry_atomic(sta_issue_atomic),
      .xlate_mode        (xlate_mode),
      .flush_valid       (flush_valid),
      .flush_sq_tail     (flush_sq_tail),
      .tlb               (tlb),
      .pmp               (pmp),
      .resolve_valid     (resolve_valid),
      .resolve_shown     (resolve_shown),
      .resolve_pos       (resolve_pos),
      .resolve_sfence    (resolve_sfence),
      .resolve_fault     (resolve_fault),
      .resolve_word      (resolve_word),
      .resolve_byte_mask (resolve_byte_mask),
      .resolve_offset    (resolve_offset),
      .resolve_va_bit    (resolve_va_bit),
      .resolve_split     (resolve_split),
      .resolve_second    (resolve_second),
      .first_part_valid  (sta_first_part_valid),
      .resolve_uncached  (resolve_uncached),
      .ahead_valid       (ahead_valid),
      .ahead_pos         (ahead_pos),
      .ahead_page_word   (ahead_page_word),
      .ahead_byte_mask   (ahead_byte_mask),
      .done_valid        (sta_done_valid),
      .done_sq_index     (sta_done_index),
      .done_exception    (sta_done_exception),
      .done_cause        (sta_done_cause),
      .done_tval         (sta_done_tval),
      .busy              (sta_busy),
      .evt_split         (evt_split)
  );

  logic [SqIndexWidth-1:0] resolve_index;

  assign resolve_index          = resolve_pos[SqIndexWidth-1:0];

  // Search younger loads with the resolved address
  assign order.search_valid     = resolve_valid && !resolve_fault && !resolve_sfence;
  assign order.search_word      = resolve_word;
  assign order.search_byte_mask = resolve_byte_mask;
  assign order.search_sq_pos    = resolve_pos;

  // Align store data to its bytes once the address is known
  // A split store's data is rotated instead, which puts the bytes of both parts in place within
  // their own words, so forwarding and the store buffer push read one word for either part.
  logic                    std_fire;
  logic [SqIndexWidth-1:0] std_index;
  logic                    std_with_resolve;
  logic [             2:0] std_offset;
  logic                    std_aligned;
  logic                    std_split;

  // Hold ready high through reset and mask it, so the first cycle after reset accepts traffic
  logic                    ready_q;

  function automatic logic [WORD_WIDTH-1:0] rotate_bytes(input logic [WORD_WIDTH-1:0] data,
                                                         input logic [2:0] offset);
    return (data << {offset, 3'b000}) | (data >> {~offset + 3'd1, 3'b000});
  endfunction

  assign std_issue_ready = ready_q && !rst;
  assign dispatch_ready = ready_q && !rst;
  assign std_fire = std_issue_valid && std_issue_ready && entry_valid[std_issue_sq_index];
  assign std_index = std_issue_sq_index;
  assign std_with_resolve = resolve_valid && !resolve_fault && !resolve_sfence &&
      !resolve_second && resolve_index == std_index;
  assign std_aligned = entry_kind[std_index] != KIND_SFENCE &&
      ((entry_addr_valid[std_index] && !entry_fault[std_index]) || std_with_resolve);
  assign std_split = std_with_resolve ? resolve_split : entry_split[std_index];
  assign std_offset = std_with_resolve ? resolve_offset : entry_offset[std_index];

  // Complete fences at the head
  logic                           head_valid;
  logic          [KIND_WIDTH-1:0] head_kind;
  logic                           head_oldest;
  logic                           head_fence_kind;
  logic                           head_needs_empty;
  logic                           head_operands;
  logic                           fence_complete;
  logic                           sb_empty;
  sfence_state_e                  sfence_state;

  always_comb begin
    head_valid = entry_valid[head_index] && head != tail;
    head_kind = entry_kind[head_index];
    head_oldest = head_valid && entry_rob_id[head_index] == oldest_rob_id &&
        !entry_done[head_index] &&
        head == commit_pos;
    head_fence_kind = head_kind == KIND_FENCE || head_kind == KIND_FENCE_I ||
        head_kind == KIND_SFENCE;

    // Treat I and O like R and W
    head_needs_empty = head_kind != KIND_FENCE ||
        ((entry_pred[head_index][FENCE_BIT_W] || entry_pred[head_index][FENCE_BIT_O]) &&
         (entry_succ[head_index][FENCE_BIT_R] || entry_succ[head_index][FENCE_BIT_I]));
    head_operands = head_kind != KIND_SFENCE ||
        ((!entry_pred[head_index][0] || entry_addr_valid[head_index]) &&
         (!entry_pred[head_index][1] || entry_data_valid[head_index]));

    // Stop new store addresses so the pipe drains and the completion port is free
    sta_block = head_oldest && head_fence_kind && head_operands;
    fence_complete = sta_block && !sta_busy && (!head_needs_empty || sb_empty) &&
        (head_kind != KIND_SFENCE || (sfence_state == SFENCE_WAIT && sfence.done)) &&
        !position_flushed(flush_valid, QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
                          QUEUE_POS_MAX_WIDTH'(head), SqIndexWidth);
  end

  // Request SFENCE.VMA from the DTLB
  always_ff @(posedge clk) begin
    if (rst) sfence_state <= SFENCE_IDLE;
    else if (flush_valid) sfence_state <= SFENCE_IDLE;
    else begin
      case (sfence_state)
        SFENCE_IDLE:
        if (sta_block && head_kind == KIND_SFENCE && !sta_busy && sb_empty)
          sfence_state <= SFENCE_REQUEST;
        SFENCE_REQUEST: if (sfence.req_ready) sfence_state <= SFENCE_WAIT;
        SFENCE_WAIT: if (sfence.done) sfence_state <= SFENCE_IDLE;
        default: sfence_state <= SFENCE_IDLE;
      endcase
    end
  end

  assign sfence.req_valid     = !rst && sfence_state == SFENCE_REQUEST;
  assign sfence.req_has_vaddr = entry_pred[head_index][0];
  assign sfence.req_vpn       = entry_word[head_index][VPN_WIDTH-1:0];
  assign sfence.req_has_asid  = entry_pred[head_index][1];
  assign sfence.req_asid      = entry_data[head_index][ASID_WIDTH-1:0];
  assign nonspec_busy         = !rst && sfence_state != SFENCE_IDLE;

  // Report completions and flush requests
  logic sta_done_live;

  assign sta_done_live = sta_done_valid && !fence_complete;

  // Re-execute the oldest load that an ordering check names. A resolving store, a load that
  // completes, a fence with R after it and an acquire atomic can each name one in a cycle.
  logic                    fence_acquire;
  logic                    marked_flush;
  logic                    load_flush_valid;
  logic [ROB_ID_WIDTH-1:0] load_flush_rob_id;

  function automatic logic rob_before(input logic [ROB_ID_WIDTH-1:0] a,
                                      input logic [ROB_ID_WIDTH-1:0] b);
    return ROB_ID_WIDTH'(a - oldest_rob_id) < ROB_ID_WIDTH'(b - oldest_rob_id);
  endfunction

  // Compare the three candidates pairwise in parallel, so that only one ROB id subtraction and
  // compare lies between the late LQ picks and the flush request
  logic violation_flush;
  logic expose_first;
  logic marked_first;
  logic expose_before_violation;
  logic marked_before_violation;
  logic marked_before_expose;

  always_comb begin
    fence_acquire = fence_complete && head_kind == KIND_FENCE &&
        (entry_succ[head_index][FENCE_BIT_R] || entry_succ[head_index][FENCE_BIT_I]);
    marked_flush = order.marked_valid && (fence_acquire || atomic.exposer_done);
    violation_flush = (sta_done_live || sta_first_part_valid) && order.violation_valid;

    expose_before_violation = rob_before(order.expose_rob_id, order.violation_rob_id);
    marked_before_violation = rob_before(order.marked_rob_id, order.violation_rob_id);
    marked_before_expose = rob_before(order.marked_rob_id, order.expose_rob_id);

    expose_first = order.expose_valid && (!violation_flush || expose_before_violation);
    marked_first = marked_flush && (expose_first ? marked_before_expose :
        (!violation_flush || marked_before_violation));

    load_flush_valid = violation_flush || order.expose_valid || marked_flush;
    load_flush_rob_id = order.violation_rob_id;
    if (marked_first) load_flush_rob_id = order.marked_rob_id;
    else if (expose_first) load_flush_rob_id = order.expose_rob_id;
  end

  // Outputs from flops are masked in reset, which covers the cycle before the first reset edge
  always_comb begin
    st_done_valid = !rst && (fence_complete || sta_done_live);
    st_done_sq_index = fence_complete ? head_index : sta_done_index;
    st_done_rob_id = fence_complete ? entry_rob_id[head_index] : entry_rob_id[sta_done_index];
    st_done_exception = !fence_complete && sta_done_exception;
    st_done_cause = sta_done_cause;
    st_done_tval = sta_done_tval;

    flush_req_valid = 1'b0;
    flush_req_rob_id = entry_rob_id[head_index];
    flush_req_younger_only = 1'b1;
    if (rst) flush_req_valid = 1'b0;
    else if (fence_complete && head_kind != KIND_FENCE) flush_req_valid = 1'b1;
    else if (load_flush_valid) begin
      flush_req_valid = 1'b1;
      flush_req_rob_id = load_flush_rob_id;
      flush_req_younger_only = 1'b0;
    end
  end

  // Move the committed head to the store buffer
  logic head_committed;
  logic head_store;
  logic sb_push_ready;
  logic depart;

  // Push a split store as two entries in consecutive pushes, the first part first
  logic head_second_q;
  logic head_split;
  logic [WORD_ADDR_WIDTH-1:0] push_word;
  logic [BYTES_PER_WORD-1:0] push_byte_mask;
  logic [WORD_WIDTH-1:0] push_data;
  logic push_va_bit;

  assign head_committed = head != commit_pos;
  assign head_store = head_kind == KIND_STORE;
  assign head_split = entry_split[head_index];
  assign depart = head_committed && (!head_store || (sb_push_ready && (!head_split || head_second_q)));

  always_ff @(posedge clk) begin
    if (rst) head_second_q <= 1'b0;
    else if (head_committed && head_store && head_split && sb_push_ready)
      head_second_q <= !head_second_q;
  end

  always_comb begin
    push_word      = entry_word[head_index];
    push_byte_mask = entry_byte_mask[head_index];
    push_data      = entry_data[head_index];
    push_va_bit    = entry_va_bit[head_index];
    if (head_split && head_second_q) begin
      push_word      = entry_word2[head_index];
      push_byte_mask = entry_byte_mask2[head_index];
      push_va_bit    = entry_va_bit2[head_index];
    end
  end

  logic [SB_ENTRIES-1:0]                      sb_fwd_valid;
  logic [SB_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] sb_fwd_line;
  logic [SB_ENTRIES-1:0][     LINE_BYTES-1:0] sb_fwd_byte_mask;
  logic [SB_ENTRIES-1:0][       LineBits-1:0] sb_fwd_data;
  logic [SB_ENTRIES-1:0][     SB_ENTRIES-1:0] sb_fwd_older;
  logic                                       epoch_start;

  // A fence with W before W, or FENCE.TSO, opens a new epoch as it leaves
  assign epoch_start = depart && head_kind == KIND_FENCE &&
      (entry_tso[head_index] ||
       ((entry_pred[head_index][FENCE_BIT_W] || entry_pred[head_index][FENCE_BIT_O]) &&
        (entry_succ[head_index][FENCE_BIT_W] || entry_succ[head_index][FENCE_BIT_O])));

  flg_sb #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_sb (
      .clk            (clk),
      .rst            (rst),
      .push_valid     (head_committed && head_store),
      .push_ready     (sb_push_ready),
      .push_word      (push_word),
      .push_byte_mask (push_byte_mask),
      .push_data      (push_data),
      .push_va_bit    (push_va_bit),
      .push_uncached  (entry_uncached[head_index]),
      .epoch_start    (epoch_start),
      .empty          (sb_empty),
      .fwd_valid      (sb_fwd_valid),
      .fwd_line       (sb_fwd_line),
      .fwd_byte_mask  (sb_fwd_byte_mask),
      .fwd_data       (sb_fwd_data),
      .fwd_older      (sb_fwd_older),
      .dc             (dc),
      .coh            (coh),
      .uncached       (uncached),
      .sq_drained     (sq_drained),
      .evt_store_error(evt_store_error),
      .evt_full_search(evt_sb_full_search)
  );

  // Forward to both load pipes
  logic [SQ_ENTRIES-1:0] fwd_addr_valid;
  logic [SQ_ENTRIES-1:0] fwd_addr2_valid;
  logic [SQ_ENTRIES-1:0] fwd_data_ready;
  logic                  fwd_resolve_valid;
  logic                  fwd_resolve_forwards;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      fwd_addr_valid[entry] = entry_addr_valid[entry] && !entry_fault[entry] &&
          !entry_uncached[entry] && writes_memory(entry_kind[entry]);
      fwd_addr2_valid[entry] = fwd_addr_valid[entry] && entry_addr2_valid[entry];
      fwd_data_ready[entry] = entry_data_valid[entry] && entry_kind[entry] == KIND_STORE;
    end
  end

  // Show a resolving address to the pipes before the fault and PMA checks of its entry. Only
  // stores, SCs, AMOs and SFENCE.VMA take the store-address pipe.
  // The flush check is left out to keep flush_sq_tail off the cancel and writeback outputs. A
  // store that a flush discards is older than no surviving load, so only loads discarded in the
  // same cycle can meet it.
  assign fwd_resolve_valid = resolve_shown && !resolve_sfence;
  assign fwd_resolve_forwards = !resolve_fault && !resolve_uncached;

  flg_stlf #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_stlf0 (
      .clk              (clk),
      .rst              (rst),
      .sq_valid         (entry_valid),
      .sq_wrap          (entry_wrap),
      .sq_addr_valid    (fwd_addr_valid),
      .sq_data_ready    (fwd_data_ready),
      .sq_word          (entry_word),
      .sq_byte_mask     (entry_byte_mask),
      .sq_data          (entry_data),
      .sq_head          (head),
      .sq_addr2_valid   (fwd_addr2_valid),
      .sq_word2         (entry_word2),
      .sq_byte_mask2    (entry_byte_mask2),
      .resolve_valid    (fwd_resolve_valid),
      .resolve_forwards (fwd_resolve_forwards),
      .resolve_second   (resolve_second),
      .resolve_word     (resolve_word),
      .resolve_byte_mask(resolve_byte_mask),
      .resolve_pos      (resolve_pos),
      .ahead_valid      (ahead_valid),
      .ahead_page_word  (ahead_page_word),
      .ahead_byte_mask  (ahead_byte_mask),
      .ahead_pos        (ahead_pos),
      .sb_valid         (sb_fwd_valid),
      .sb_line          (sb_fwd_line),
      .sb_byte_mask     (sb_fwd_byte_mask),
      .sb_data          (sb_fwd_data),
      .sb_older         (sb_fwd_older),
      .port             (stlf0)
  );

  flg_stlf #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES)
  ) u_stlf1 (
      .clk              (clk),
      .rst              (rst),
      .sq_valid         (entry_valid),
      .sq_wrap          (entry_wrap),
      .sq_addr_valid    (fwd_addr_valid),
      .sq_data_ready    (fwd_data_ready),
      .sq_word          (entry_word),
      .sq_byte_mask     (entry_byte_mask),
      .sq_data          (entry_data),
      .sq_head          (head),
      .sq_addr2_valid   (fwd_addr2_valid),
      .sq_word2         (entry_word2),
      .sq_byte_mask2    (entry_byte_mask2),
      .resolve_valid    (fwd_resolve_valid),
      .resolve_forwards (fwd_resolve_forwards),
      .resolve_second   (resolve_second),
      .resolve_word     (resolve_word),
      .resolve_byte_mask(resolve_byte_mask),
      .resolve_pos      (resolve_pos),
      .ahead_valid      (ahead_valid),
      .ahead_page_word  (ahead_page_word),
      .ahead_byte_mask  (ahead_byte_mask),
      .ahead_pos        (ahead_pos),
      .sb_valid         (sb_fwd_valid),
      .sb_line          (sb_fwd_line),
      .sb_byte_mask     (sb_fwd_byte_mask),
      .sb_data          (sb_fwd_data),
      .sb_older         (sb_fwd_older),
      .port             (stlf1)
  );

  // Advance the pointers and counts

  assign head_next = depart ? pos_add(head, 2'd1) : head;
  assign tail_next = flush_valid ? flush_sq_tail : pos_add(tail, alloc_count);
  assign commit_pos_next = pos_add(commit_pos, commit_sq_count);
  assign sq_drained = head_next == commit_pos_next;

  always_ff @(posedge clk) begin
    if (rst) begin
      head          <= '0;
      tail          <= '0;
      commit_pos    <= '0;
      sq_tail       <= '0;
      sq_free_count <= SqCountWidth'(SQ_ENTRIES);
      ready_q       <= 1'b1;
    end else begin
      head          <= head_next;
      tail          <= tail_next;
      commit_pos    <= commit_pos_next;
      sq_tail       <= tail_next;
      sq_free_count <= SqCountWidth'(SQ_ENTRIES) - occupancy(head_next, tail_next);
      ready_q       <= 1'b1;
    end
  end

  // Announce a store whose address and data have both arrived, from whichever came last
  logic data_completes;
  logic addr_completes;

  assign data_completes = std_fire && entry_kind[std_index] == KIND_STORE &&
      (entry_addr_valid[std_index] || (resolve_valid && resolve_index == std_index)) &&
      !position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
      QUEUE_POS_MAX_WIDTH'({entry_wrap[std_index], std_index}),
      SqIndexWidth
  );
  assign addr_completes = resolve_valid && entry_kind[resolve_index] == KIND_STORE &&
      (resolve_fault || entry_data_valid[resolve_index]) &&
      !position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
      QUEUE_POS_MAX_WIDTH'(resolve_pos),
      SqIndexWidth
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      order.data_ready_valid <= 1'b0;
      order.addr_ready_valid <= 1'b0;
    end else begin
      order.data_ready_valid <= data_completes;
      order.addr_ready_valid <= addr_completes;
    end
  end

  always_ff @(posedge clk) begin
    if (std_fire) order.data_ready_sq_pos <= {entry_wrap[std_index], std_index};
    if (resolve_valid) order.addr_ready_sq_pos <= resolve_pos;
  end

  // Train the dependence predictor on every violation of a resolving store
  assign mdp.train_valid = !rst && (sta_done_live || sta_first_part_valid) && order.violation_valid;
  assign mdp.train_lq_index = order.violation_lq_index;
  assign mdp.train_sq_index = sta_done_index;

  assign order.sq_head = head;

  // Report the address pass of an SC or AMO to its LQ entry
  logic done_atomic;

  assign done_atomic = entry_kind[sta_done_index] == KIND_SC ||
      entry_kind[sta_done_index] == KIND_AMO;
  assign atomic.resolved_valid = !rst && sta_done_live && done_atomic;
  assign atomic.resolved_lq_index = entry_lq_tail[sta_done_index][LqIndexWidth-1:0];
  assign atomic.resolved_va = sta_done_tval;
  assign atomic.resolved_word = entry_word[sta_done_index];
  assign atomic.resolved_fault = st_done_exception;
  assign atomic.resolved_cause = st_done_cause;

  // Show the atomic's data, and whether every older store has reached the L1
  assign atomic.sq_data_valid = entry_data_valid[atomic.head_sq_index];
  assign atomic.sq_data = entry_data[atomic.head_sq_index];
  assign atomic.sq_drained = head == commit_pos && sb_empty;

  // Update the entries
  logic [SQ_ENTRIES-1:0] entry_alloc;

  always_comb begin
    entry_alloc = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++)
    if (slot_take[slot]) entry_alloc[slot_pos[slot][SqIndexWidth-1:0]] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid <= '0;
    end else begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (depart && head_index == SqIndexWidth'(entry)) entry_valid[entry] <= 1'b0;
        else if (entry_valid[entry] && position_flushed(
                flush_valid,
                QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
                QUEUE_POS_MAX_WIDTH'({entry_wrap[entry], SqIndexWidth'(entry)}),
                SqIndexWidth
            ))
          entry_valid[entry] <= 1'b0;
        else if (entry_alloc[entry]) entry_valid[entry] <= 1'b1;
      end
    end
  end

  // Decode the per-entry write enables, so an idle entry's fields never load
  logic [SQ_ENTRIES-1:0] resolve_enable;
  logic [SQ_ENTRIES-1:0] second_enable;
  logic [SQ_ENTRIES-1:0] data_enable;
  logic [SQ_ENTRIES-1:0][WORD_WIDTH-1:0] data_next;
  logic [SQ_ENTRIES-1:0][DISPATCH_WIDTH-1:0] alloc_slot;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic std_here;
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        alloc_slot[entry][slot] = slot_take[slot] &&
            slot_pos[slot][SqIndexWidth-1:0] == SqIndexWidth'(entry);
      end
      std_here = std_fire && std_index == SqIndexWidth'(entry);
      resolve_enable[entry] = resolve_valid && !resolve_second &&
          resolve_index == SqIndexWidth'(entry);
      second_enable[entry] = resolve_valid && resolve_second &&
          resolve_index == SqIndexWidth'(entry);

      // Shift data that came before its address into its bytes
      data_enable[entry] = std_here || (resolve_enable[entry] && entry_data_valid[entry] &&
          !resolve_sfence && !resolve_fault);
      if (std_here && !std_aligned) data_next[entry] = std_issue_data;
      else if (std_here && std_split) data_next[entry] = rotate_bytes(std_issue_data, std_offset);
      else if (std_here) data_next[entry] = std_issue_data << {std_offset, 3'b000};
      else if (resolve_split) data_next[entry] = rotate_bytes(entry_data[entry], resolve_offset);
      else data_next[entry] = entry_data[entry] << {resolve_offset, 3'b000};
    end
  end

  // Allocate at dispatch
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (alloc_slot[entry][slot]) begin
          entry_wrap[entry]    <= slot_pos[slot][SqIndexWidth];
          entry_kind[entry]    <= dispatch_kind[slot];
          entry_rob_id[entry]  <= dispatch_rob_id[slot];
          entry_size[entry]    <= dispatch_size[slot];
          entry_aq[entry]      <= dispatch_aq[slot];
          entry_rl[entry]      <= dispatch_rl[slot];
          entry_pred[entry]    <= dispatch_fence_pred[slot];
          entry_succ[entry]    <= dispatch_fence_succ[slot];
          entry_tso[entry]     <= dispatch_fence_tso[slot];
          entry_lq_tail[entry] <= slot_lq_tail[slot];
        end
      end
    end
  end

  // Resolve the address in the third cycle
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (resolve_enable[entry]) begin
        entry_word[entry]      <= resolve_word;
        entry_byte_mask[entry] <= resolve_byte_mask;
        entry_offset[entry]    <= resolve_offset;
        entry_va_bit[entry]    <= resolve_va_bit;
        entry_uncached[entry]  <= resolve_uncached;
      end
      if (second_enable[entry]) begin
        entry_word2[entry]      <= resolve_word;
        entry_byte_mask2[entry] <= resolve_byte_mask;
        entry_va_bit2[entry]    <= resolve_va_bit;
      end
      if (data_enable[entry]) entry_data[entry] <= data_next[entry];
    end
  end

  // Track the entry flags
  always_ff @(posedge clk) begin
    if (rst) begin
      entry_addr_valid  <= '0;
      entry_fault       <= '0;
      entry_split       <= '0;
      entry_addr2_valid <= '0;
      entry_data_valid  <= '0;
      entry_done        <= '0;
    end else begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (entry_alloc[entry]) begin
          entry_addr_valid[entry]  <= 1'b0;
          entry_fault[entry]       <= 1'b0;
          entry_split[entry]       <= 1'b0;
          entry_addr2_valid[entry] <= 1'b0;
          entry_data_valid[entry]  <= 1'b0;
          entry_done[entry]        <= 1'b0;
        end
        if (resolve_enable[entry]) begin
          entry_addr_valid[entry] <= 1'b1;
          entry_split[entry]      <= resolve_split;
          entry_fault[entry]      <= resolve_fault;
        end
        if (second_enable[entry] && resolve_fault) entry_fault[entry] <= 1'b1;
        if (second_enable[entry]) entry_addr2_valid[entry] <= 1'b1;
        if (std_fire && std_index == SqIndexWidth'(entry)) entry_data_valid[entry] <= 1'b1;

        // Mark completion
        if ((sta_done_live && sta_done_index == SqIndexWidth'(entry)) ||
            (fence_complete && head_index == SqIndexWidth'(entry)))
          entry_done[entry] <= 1'b1;
      end
    end
  end

endmodule
