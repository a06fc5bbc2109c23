// Store queue head and completions

module flg_sq_head
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    // Fence sets at dispatch
    input logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_pred,
    input logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_succ,
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_fence_tso,
    input logic [    SQ_ENTRIES-1:0][ DISPATCH_WIDTH-1:0] alloc_slot,

    // Pointers, commit and flush
    input logic [  SqPosWidth-1:0] head,
    input logic [  SqPosWidth-1:0] tail,
    input logic [  SqPosWidth-1:0] commit_pos,
    input logic [ROB_ID_WIDTH-1:0] oldest_rob_id,
    input logic                    flush_valid,
    input logic [  SqPosWidth-1:0] flush_sq_tail,

    // Head entry
    input logic                       head_entry_valid,
    input logic [     KIND_WIDTH-1:0] head_kind,
    input logic [   ROB_ID_WIDTH-1:0] head_rob_id,
    input logic                       head_done,
    input logic                       head_addr_valid,
    input logic                       head_data_valid,
    input logic                       head_split,
    input logic                       head_uncached,
    input logic [WORD_ADDR_WIDTH-1:0] head_word,
    input logic [ BYTES_PER_WORD-1:0] head_byte_mask,
    input logic                       head_va_bit,
    input logic [WORD_ADDR_WIDTH-1:0] head_word2,
    input logic [ BYTES_PER_WORD-1:0] head_byte_mask2,
    input logic                       head_va_bit2,
    input logic [     WORD_WIDTH-1:0] head_data,

    // Fence completion
    input  logic sta_busy,
    output logic sta_block,
    output logic fence_complete,

    // Store buffer push
    input  logic                       sb_empty,
    input  logic                       sb_push_ready,
    output logic                       push_valid,
    output logic [WORD_ADDR_WIDTH-1:0] push_word,
    output logic [ BYTES_PER_WORD-1:0] push_byte_mask,
    output logic [     WORD_WIDTH-1:0] push_data,
    output logic                       push_va_bit,
    output logic                       push_uncached,
    output logic                       epoch_start,
    output logic                       depart,

    // Resolving address and its entry
    input logic                       resolve_valid,
    input logic [     SqPosWidth-1:0] resolve_pos,
    input logic                       resolve_fault,
    input logic                       resolve_sfence,
    input logic [WORD_ADDR_WIDTH-1:0] resolve_word,
    input logic [ BYTES_PER_WORD-1:0] resolve_byte_mask,
    input logic [     KIND_WIDTH-1:0] resolve_kind,
    input logic                       resolve_data_valid,

    // Store data and its entry
    input logic                    std_fire,
    input logic [SqIndexWidth-1:0] std_index,
    input logic [  KIND_WIDTH-1:0] std_kind,
    input logic                    std_addr_valid,
    input logic                    std_wrap,

    // Address pass completion and its entry
    input  logic                       sta_done_valid,
    input  logic [   SqIndexWidth-1:0] sta_done_index,
    input  logic                       sta_done_exception,
    input  logic [    CAUSE_WIDTH-1:0] sta_done_cause,
    input  logic [       VA_WIDTH-1:0] sta_done_tval,
    input  logic                       sta_first_part_valid,
    input  logic [     KIND_WIDTH-1:0] done_kind,
    input  logic [   LqIndexWidth-1:0] done_lq_index,
    input  logic [   ROB_ID_WIDTH-1:0] done_rob_id,
    input  logic [WORD_ADDR_WIDTH-1:0] done_word,
    output logic                       sta_done_live,

    // Atomic's data
    output logic [SqIndexWidth-1:0] atomic_index,
    input  logic                    atomic_data_valid,
    input  logic [  WORD_WIDTH-1:0] atomic_data,

    // Completion and flush request
    output logic                    st_done_valid,
    output logic [SqIndexWidth-1:0] st_done_sq_index,
    output logic [ROB_ID_WIDTH-1:0] st_done_rob_id,
    output logic                    st_done_exception,
    output logic [ CAUSE_WIDTH-1:0] st_done_cause,
    output logic [        XLEN-1:0] st_done_tval,
    output logic                    flush_req_valid,
    output logic [ROB_ID_WIDTH-1:0] flush_req_rob_id,
    output logic                    flush_req_younger_only,
    output logic                    nonspec_busy,

    flg_sfence_if.sq sfence,
    flg_order_if.sq  order,
    flg_mdp_if.sq    mdp,
    flg_atomic_if.sq atomic
);

  typedef enum logic [1:0] {
    SFENCE_IDLE,
    SFENCE_REQUEST,
    SFENCE_WAIT
  } sfence_state_e;

  // Fence sets, read only at the head
  logic [  SQ_ENTRIES-1:0][FENCE_SET_WIDTH-1:0] entry_pred;
  logic [  SQ_ENTRIES-1:0][FENCE_SET_WIDTH-1:0] entry_succ;
  logic [  SQ_ENTRIES-1:0]                      entry_tso;

  logic [SqIndexWidth-1:0]                      head_index;
  logic [SqIndexWidth-1:0]                      resolve_index;

  assign head_index    = head[SqIndexWidth-1:0];
  assign resolve_index = resolve_pos[SqIndexWidth-1:0];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (alloc_slot[entry][slot]) begin
          entry_pred[entry] <= dispatch_fence_pred[slot];
          entry_succ[entry] <= dispatch_fence_succ[slot];
          entry_tso[entry]  <= dispatch_fence_tso[slot];
        end
      end
    end
  end

  // Complete fences at the head
  logic          head_valid;
  logic          head_oldest;
  logic          head_fence_kind;
  logic          head_flushed;
  logic          head_needs_empty;
  logic          head_operands;
  logic          fence_acquire;
  sfence_state_e sfence_state;

  always_comb begin
    head_valid = head_entry_valid && head != tail;
    head_oldest = head_valid && head_rob_id == oldest_rob_id && !head_done && head == commit_pos;
    head_fence_kind = head_kind == KIND_FENCE || head_kind == KIND_FENCE_I ||
        head_kind == KIND_SFENCE;
    head_flushed = position_flushed(flush_valid, QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
                                    QUEUE_POS_MAX_WIDTH'(head), SqIndexWidth);

    // Treat I and O like R and W
    head_needs_empty = head_kind != KIND_FENCE ||
        ((entry_pred[head_index][FENCE_BIT_W] || entry_pred[head_index][FENCE_BIT_O]) &&
         (entry_succ[head_index][FENCE_BIT_R] || entry_succ[head_index][FENCE_BIT_I]));
    head_operands = head_kind != KIND_SFENCE ||
        ((!entry_pred[head_index][0] || head_addr_valid) &&
         (!entry_pred[head_index][1] || head_data_valid));

    // Stop new store addresses so the pipe drains and the completion port is free
    sta_block = head_oldest && head_fence_kind && head_operands;
    fence_complete = sta_block && !sta_busy && (!head_needs_empty || sb_empty) &&
        (head_kind != KIND_SFENCE || (sfence_state == SFENCE_WAIT && sfence.done)) &&
        !head_flushed;
    fence_acquire = fence_complete && head_kind == KIND_FENCE &&
        (entry_succ[head_index][FENCE_BIT_R] || entry_succ[head_index][FENCE_BIT_I]);
  end

  // Request SFENCE.VMA from the DTLB
  // Only a flush that discards the head ends the request. A flush of younger operations must
  // neither withdraw an offered request nor forget one that the L2 TLB has taken.
  always_ff @(posedge clk) begin
    if (rst) sfence_state <= SFENCE_IDLE;
    else if (head_flushed) sfence_state <= SFENCE_IDLE;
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
  assign sfence.req_vpn       = head_word[VPN_WIDTH-1:0];
  assign sfence.req_has_asid  = entry_pred[head_index][1];
  assign sfence.req_asid      = head_data[ASID_WIDTH-1:0];
  assign nonspec_busy         = !rst && sfence_state != SFENCE_IDLE;

  // Move the committed head to the store buffer
  logic head_committed;
  logic head_store;

  // Push a split store as two entries in consecutive pushes, the first part first
  logic head_second_q;

  assign head_committed = head != commit_pos;
  assign head_store = head_kind == KIND_STORE;
  assign push_valid = head_committed && head_store;
  assign push_uncached = head_uncached;
  assign depart = head_committed && (!head_store || (sb_push_ready && (!head_split || head_second_q)));

  always_ff @(posedge clk) begin
    if (rst) head_second_q <= 1'b0;
    else if (head_committed && head_store && head_split && sb_push_ready)
      head_second_q <= !head_second_q;
  end

  always_comb begin
    push_word      = head_word;
    push_byte_mask = head_byte_mask;
    push_data      = head_data;
    push_va_bit    = head_va_bit;
    if (head_split && head_second_q) begin
      push_word      = head_word2;
      push_byte_mask = head_byte_mask2;
      push_va_bit    = head_va_bit2;
    end
  end

  // A fence with W before W, or FENCE.TSO, opens a new epoch as it leaves
  assign epoch_start = depart && head_kind == KIND_FENCE &&
      (entry_tso[head_index] ||
       ((entry_pred[head_index][FENCE_BIT_W] || entry_pred[head_index][FENCE_BIT_O]) &&
        (entry_succ[head_index][FENCE_BIT_W] || entry_succ[head_index][FENCE_BIT_O])));


  // Search younger loads with the resolved address
  assign order.search_valid = resolve_valid && !resolve_fault && !resolve_sfence;
  assign order.search_word = resolve_word;
  assign order.search_byte_mask = resolve_byte_mask;
  assign order.search_sq_pos = resolve_pos;

  // Report completions and flush requests
  assign sta_done_live = sta_done_valid && !fence_complete;

  // Re-execute the oldest load that an ordering check names. A resolving store, a load that
  // completes, a fence with R after it and an acquire atomic can each name one in a cycle.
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
    st_done_rob_id = fence_complete ? head_rob_id : done_rob_id;
    st_done_exception = !fence_complete && sta_done_exception;
    st_done_cause = sta_done_cause;
    st_done_tval = sta_done_tval;

    flush_req_valid = 1'b0;
    flush_req_rob_id = head_rob_id;
    flush_req_younger_only = 1'b1;
    if (rst) flush_req_valid = 1'b0;
    else if (fence_complete && head_kind != KIND_FENCE) flush_req_valid = 1'b1;
    else if (load_flush_valid) begin
      flush_req_valid = 1'b1;
      flush_req_rob_id = load_flush_rob_id;
      flush_req_younger_only = 1'b0;
    end
  end

  // Announce a store whose address and data have both arrived, from whichever came last
  logic data_completes;
  logic addr_completes;

  assign data_completes = std_fire && std_kind == KIND_STORE &&
      (std_addr_valid || (resolve_valid && resolve_index == std_index)) &&
      !position_flushed(
      flush_valid,
      QUEUE_POS_MAX_WIDTH'(flush_sq_tail),
      QUEUE_POS_MAX_WIDTH'({std_wrap, std_index}),
      SqIndexWidth
  );
  assign addr_completes = resolve_valid && resolve_kind == KIND_STORE &&
      (resolve_fault || resolve_data_valid) &&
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
    if (std_fire) order.data_ready_sq_pos <= {std_wrap, std_index};
    if (resolve_valid) order.addr_ready_sq_pos <= resolve_pos;
  end

  // Train the dependence predictor on every violation of a resolving store
  assign mdp.train_valid = !rst && (sta_done_live || sta_first_part_valid) && order.violation_valid;
  assign mdp.train_lq_index = order.violation_lq_index;
  assign mdp.train_sq_index = sta_done_index;

  assign order.sq_head = head;

  // Report the address pass of an SC or AMO to its LQ entry
  logic done_atomic;

  assign done_atomic = done_kind == KIND_SC || done_kind == KIND_AMO;
  assign atomic.resolved_valid = !rst && sta_done_live && done_atomic;
  assign atomic.resolved_lq_index = done_lq_index;
  assign atomic.resolved_va = sta_done_tval;
  assign atomic.resolved_word = done_word;
  assign atomic.resolved_fault = st_done_exception;
  assign atomic.resolved_cause = st_done_cause;

  // Show the atomic's data, and whether every older store has reached the L1
  assign atomic_index = atomic.head_sq_index;
  assign atomic.sq_data_valid = atomic_data_valid;
  assign atomic.sq_data = atomic_data;
  assign atomic.sq_drained = head == commit_pos && sb_empty;

endmodule
