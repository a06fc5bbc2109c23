// Store queue proof environment

module flg_sq_core_env
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 4,
    parameter  int SQ_ENTRIES   = 4,
    parameter  int SB_ENTRIES   = 4,
    parameter  int IdWidth      = 5,
    localparam int IdCount      = 1 << IdWidth,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1,
    localparam int SqCountWidth = $clog2(SQ_ENTRIES + 1),
    localparam int LqPosWidth   = $clog2(LQ_ENTRIES) + 1
) (
    input logic clk,
    input logic rst,

    // Core
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_valid,
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_fence,
    input logic [DISPATCH_WIDTH-1:0][     SIZE_WIDTH-1:0] dispatch_size,
    input logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_pred,
    input logic [DISPATCH_WIDTH-1:0][FENCE_SET_WIDTH-1:0] dispatch_fence_succ,
    input logic [DISPATCH_WIDTH-1:0]                      dispatch_fence_tso,

    input logic                        sta_issue_valid,
    input logic [    SqIndexWidth-1:0] sta_issue_sq_index,
    input logic [            XLEN-1:0] sta_issue_base,
    input logic [OFFSET_IMM_WIDTH-1:0] sta_issue_offset,
    input logic                        std_issue_valid,
    input logic [    SqIndexWidth-1:0] std_issue_sq_index,

    input logic [COMMIT_COUNT_WIDTH-1:0] commit_sq_count,
    input logic                          flush_valid,
    input logic [        SqPosWidth-1:0] flush_sq_tail,

    // DTLB
    input logic                 tlb_page_fault,
    input logic                 tlb_access_fault,
    input logic [PPN_WIDTH-1:0] tlb_ppn,

    // L1 and miss handling, driven by the proof
    flg_dc_store_if dc,
    flg_sb_coh_if   coh,

    // Start and tracked byte
    output logic                       started,
    output logic [WORD_ADDR_WIDTH-1:0] tracked_word,
    output logic [                2:0] tracked_byte,

    // SQ state
    output logic [SqPosWidth-1:0] sq_tail,
    output logic                  sq_drained,

    // Shadow of the SQ entries as the core sees them
    output logic [           7:0]      next_id,
    output logic [SQ_ENTRIES-1:0]      live,
    output logic [SQ_ENTRIES-1:0]      wrap,
    output logic [SQ_ENTRIES-1:0]      fence,
    output logic [SQ_ENTRIES-1:0][7:0] entry_id,
    output logic [SQ_ENTRIES-1:0]      addr_issued,
    output logic [SQ_ENTRIES-1:0]      data_issued,
    output logic [SQ_ENTRIES-1:0]      done,
    output logic [SQ_ENTRIES-1:0]      faulted,
    output logic [SQ_ENTRIES-1:0]      covers,
    output logic [SqPosWidth-1:0]      commit_pos,
    output logic [   IdCount-1:0]      committed_ids,
    output logic [           7:0]      youngest_committed
);

  localparam logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] AllMemory = {PMA_REGIONS{PMA_MEMORY}};

  flg_tlb_lookup_if tlb ();
  flg_pmp_if pmp ();
  flg_order_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) order ();
  flg_stlf_if #(.SQ_ENTRIES(SQ_ENTRIES)) stlf0 ();
  flg_stlf_if #(.SQ_ENTRIES(SQ_ENTRIES)) stlf1 ();
  flg_sfence_if sfence ();
  flg_atomic_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) atomic ();
  flg_mdp_if #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) mdp ();
  flg_uncached_store_if #(.SB_ENTRIES(SB_ENTRIES)) uncached ();

  // SQ
  logic [DISPATCH_WIDTH-1:0][KIND_WIDTH-1:0] dispatch_kind;
  logic [DISPATCH_WIDTH-1:0][ROB_ID_WIDTH-1:0] dispatch_rob_id;
  logic [7:0] oldest_rob_id;

  logic dispatch_ready;
  logic [SqCountWidth-1:0] sq_free_count;
  logic sta_issue_ready;
  logic std_issue_ready;
  logic [XLEN-1:0] std_issue_data;
  logic st_done_valid;
  logic [SqIndexWidth-1:0] st_done_sq_index;
  logic st_done_exception;

  /* verilator lint_off PINCONNECTEMPTY */
  flg_sq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .SB_ENTRIES(SB_ENTRIES),
      .PMA_CLASS (AllMemory)
  ) u_sq (
      .clk                   (clk),
      .rst                   (rst),
      .dispatch_ready        (dispatch_ready),
      .dispatch_valid        (dispatch_valid),
      .dispatch_kind         (dispatch_kind),
      .dispatch_rob_id       (dispatch_rob_id),
      .dispatch_size         (dispatch_size),
      .dispatch_aq           ('0),
      .dispatch_rl           ('0),
      .dispatch_fence_pred   (dispatch_fence_pred),
      .dispatch_fence_succ   (dispatch_fence_succ),
      .dispatch_fence_tso    (dispatch_fence_tso),
      .sq_tail               (sq_tail),
      .sq_free_count         (sq_free_count),
      .lq_tail               (LqPosWidth'(0)),
      .sta_issue_valid       (sta_issue_valid),
      .sta_issue_ready       (sta_issue_ready),
      .sta_issue_sq_index    (sta_issue_sq_index),
      .sta_issue_base        (sta_issue_base),
      .sta_issue_offset      (sta_issue_offset),
      .std_issue_valid       (std_issue_valid),
      .std_issue_ready       (std_issue_ready),
      .std_issue_sq_index    (std_issue_sq_index),
      .std_issue_data        (std_issue_data),
      .st_done_valid         (st_done_valid),
      .st_done_sq_index      (st_done_sq_index),
      .st_done_rob_id        (),
      .st_done_exception     (st_done_exception),
      .st_done_cause         (),
      .st_done_tval          (),
      .commit_sq_count       (commit_sq_count),
      .oldest_rob_id         (oldest_rob_id),
      .flush_valid           (flush_valid),
      .flush_sq_tail         (flush_sq_tail),
      .flush_req_valid       (),
      .flush_req_rob_id      (),
      .flush_req_younger_only(),
      .nonspec_busy          (),
      .xlate_mode            (XLATE_BARE),
      .tlb                   (tlb),
      .pmp                   (pmp),
      .order                 (order),
      .stlf0                 (stlf0),
      .stlf1                 (stlf1),
      .dc                    (dc),
      .coh                   (coh),
      .sfence                (sfence),
      .atomic                (atomic),
      .mdp                   (mdp),
      .uncached              (uncached),
      .evt_store_error       (),
      .evt_sb_full_search    (),
      .evt_split             ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign sq_drained = atomic.sq_drained;

  // Start in reset
  flg_formal_start u_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  // Track one byte, chosen freely by the solver
  always_ff @(posedge clk) begin
    tracked_word <= tracked_word;
    tracked_byte <= tracked_byte;
  end

  // Number every SQ operation in program order, and use the number as ROB id and store data
  logic [DISPATCH_WIDTH-1:0][SqPosWidth-1:0] dispatch_pos;
  logic [1:0] dispatch_count;

  always_comb begin
    logic [1:0] earlier;
    earlier = '0;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      dispatch_kind[slot] = dispatch_fence[slot] ? KIND_FENCE : KIND_STORE;
      dispatch_rob_id[slot] = next_id + 8'(earlier);
      dispatch_pos[slot] = sq_tail + SqPosWidth'(earlier);
      if (dispatch_valid[slot]) earlier = earlier + 1'b1;
    end
    dispatch_count = earlier;
  end

  // Leave loads, atomics, SFENCE.VMA, uncached stores and the load pipes to their own proofs
  assign tlb.hit = !tlb_page_fault && !tlb_access_fault;
  assign tlb.miss = 1'b0;
  assign tlb.miss_id_valid = 1'b0;
  assign tlb.miss_id = '0;
  assign tlb.page_fault = tlb_page_fault;
  assign tlb.access_fault = tlb_access_fault;
  assign tlb.ppn = tlb_ppn;
  assign pmp.machine_mode = 1'b1;
  assign pmp.rule_on = '0;
  assign pmp.rule_low = '0;
  assign pmp.rule_high = '0;
  assign pmp.rule_read = '0;
  assign pmp.rule_write = '0;
  assign pmp.rule_locked = '0;
  assign order.violation_valid = 1'b0;
  assign order.violation_lq_index = '0;
  assign order.violation_rob_id = '0;
  assign order.expose_valid = 1'b0;
  assign order.expose_rob_id = '0;
  assign order.marked_valid = 1'b0;
  assign order.marked_rob_id = '0;
  assign stlf0.tlb_valid = 1'b0;
  assign stlf0.tlb_page_offset = '0;
  assign stlf0.tlb_byte_mask = '0;
  assign stlf0.tlb_sq_tail = '0;
  assign stlf0.data_valid = 1'b0;
  assign stlf0.data_pa = '0;
  assign stlf1.tlb_valid = 1'b0;
  assign stlf1.tlb_page_offset = '0;
  assign stlf1.tlb_byte_mask = '0;
  assign stlf1.tlb_sq_tail = '0;
  assign stlf1.data_valid = 1'b0;
  assign stlf1.data_pa = '0;
  assign sfence.req_ready = 1'b0;
  assign sfence.done = 1'b0;
  assign atomic.head_sq_index = '0;
  assign atomic.exposer_done = 1'b0;
  assign uncached.accept = 1'b0;
  assign uncached.done_valid = 1'b0;
  assign uncached.done_index = '0;

  // Keep a shadow of every SQ entry as the core sees it
  logic sta_fire;
  logic std_fire;

  assign sta_fire = sta_issue_valid && sta_issue_ready;
  assign std_fire = std_issue_valid && std_issue_ready;
  assign std_issue_data = {BYTES_PER_WORD{entry_id[std_issue_sq_index]}};

  function automatic logic [SqPosWidth-1:0] distance(input logic [SqPosWidth-1:0] from,
                                                     input logic [SqPosWidth-1:0] to);
    return to - from;
  endfunction

  function automatic logic [SqPosWidth-1:0] position(input int entry, input logic entry_wrap);
    return {entry_wrap, SqIndexWidth'(entry)};
  endfunction

  // Commit each operation at the commit point once it has completed
  logic [SqPosWidth-1:0] commit_next;
  logic [SQ_ENTRIES-1:0] commit_now;

  assign commit_next = commit_pos + SqPosWidth'(commit_sq_count);

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++)
    commit_now[entry] = live[entry] &&
        distance(commit_pos, position(entry, wrap[entry])) < SqPosWidth'(commit_sq_count);
  end

  always_comb begin
    if (!rst) begin
      assume (SqPosWidth'(commit_sq_count) <= distance(commit_pos, sq_tail));
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (commit_now[entry]) begin
          assume (done[entry] && !faulted[entry] && (fence[entry] || data_issued[entry]));
        end
      end
      if (commit_sq_count != '0) assume (!flush_valid);
      if (flush_valid) begin
        assume (dispatch_valid == '0);
        assume (distance(commit_pos, flush_sq_tail) <= distance(commit_pos, sq_tail));
      end
      if (dispatch_valid != '0) assume (SqCountWidth'(dispatch_count) <= sq_free_count);
      for (int slot = 1; slot < DISPATCH_WIDTH; slot++)
      if (dispatch_valid[slot]) assume (dispatch_valid[slot-1]);
      if (sta_issue_valid) begin
        assume (live[sta_issue_sq_index] && !fence[sta_issue_sq_index] &&
                !addr_issued[sta_issue_sq_index]);
      end
      if (std_issue_valid) begin
        assume (live[std_issue_sq_index] && !fence[std_issue_sq_index] &&
                !data_issued[std_issue_sq_index]);
      end
      assume (next_id < 8'(IdCount - DISPATCH_WIDTH));
    end
  end

  // The oldest uncommitted operation is the one at the commit point
  always_comb begin
    oldest_rob_id = next_id;
    for (int entry = 0; entry < SQ_ENTRIES; entry++)
    if (live[entry] && position(entry, wrap[entry]) == commit_pos) oldest_rob_id = entry_id[entry];
  end

  // Record each committed store that writes the tracked byte
  always_ff @(posedge clk) begin
    if (rst) begin
      next_id            <= 8'd1;
      commit_pos         <= '0;
      live               <= '0;
      committed_ids      <= '0;
      youngest_committed <= '0;
    end else begin
      next_id    <= next_id + 8'(dispatch_count);
      commit_pos <= commit_next;
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (commit_now[entry]) begin
          live[entry] <= 1'b0;
          if (!fence[entry] && covers[entry]) begin
            committed_ids[entry_id[entry][IdWidth-1:0]] <= 1'b1;
            youngest_committed <= entry_id[entry];
          end
        end
        if (flush_valid && live[entry] && distance(
                commit_pos, position(entry, wrap[entry])
            ) >= distance(
                commit_pos, flush_sq_tail
            ))
          live[entry] <= 1'b0;
      end
      for (int slot = 0; slot < DISPATCH_WIDTH; slot++)
      if (dispatch_valid[slot] && dispatch_ready)
        live[dispatch_pos[slot][SqIndexWidth-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (dispatch_valid[slot] && dispatch_ready) begin
        wrap[dispatch_pos[slot][SqIndexWidth-1:0]]        <= dispatch_pos[slot][SqIndexWidth];
        fence[dispatch_pos[slot][SqIndexWidth-1:0]]       <= dispatch_fence[slot];
        entry_id[dispatch_pos[slot][SqIndexWidth-1:0]]    <= dispatch_rob_id[slot];
        addr_issued[dispatch_pos[slot][SqIndexWidth-1:0]] <= 1'b0;
        data_issued[dispatch_pos[slot][SqIndexWidth-1:0]] <= 1'b0;
        done[dispatch_pos[slot][SqIndexWidth-1:0]]        <= 1'b0;
        faulted[dispatch_pos[slot][SqIndexWidth-1:0]]     <= 1'b0;
        covers[dispatch_pos[slot][SqIndexWidth-1:0]]      <= 1'b0;
      end
    end
    if (sta_fire) addr_issued[sta_issue_sq_index] <= 1'b1;
    if (std_fire) data_issued[std_issue_sq_index] <= 1'b1;
    if (st_done_valid) begin
      done[st_done_sq_index]    <= 1'b1;
      faulted[st_done_sq_index] <= st_done_exception;
    end
    if (order.search_valid && order.search_word == tracked_word &&
        order.search_byte_mask[tracked_byte])
      covers[order.search_sq_pos[SqIndexWidth-1:0]] <= 1'b1;
  end

endmodule
