// Load queue wake and starvation checker

module flg_lq_wake_checker
  import flg_pkg::*;
#(
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int SqPosWidth   = $clog2(SQ_ENTRIES) + 1
) (
    input logic clk,
    input logic rst,

    input logic [LQ_ENTRIES-1:0] alloc_hit,
    input logic [LQ_ENTRIES-1:0] kill,
    input logic [LQ_ENTRIES-1:0] commit_hit,
    input logic [LQ_ENTRIES-1:0] entry_free,
    input logic [LQ_ENTRIES-1:0] entry_ready,
    input logic [LQ_ENTRIES-1:0] entry_starved,

    input logic [LOAD_PIPES-1:0]                         wb_valid,
    input logic [LOAD_PIPES-1:0][      LqIndexWidth-1:0] wb_lq_index,
    input logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] wb_outcome,
    input logic [LOAD_PIPES-1:0][     MSHR_ID_WIDTH-1:0] wb_wait_id,
    input logic [LOAD_PIPES-1:0]                         wb_wait_any,
    input logic [LOAD_PIPES-1:0][        SqPosWidth-1:0] wb_wait_sq_pos,
    input logic [LOAD_PIPES-1:0]                         wb_split,
    input logic [LOAD_PIPES-1:0]                         replay_valid,
    input logic [LOAD_PIPES-1:0][      LqIndexWidth-1:0] replay_index,

    input logic                          tlb_refill_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] tlb_refill_id,
    input logic                          fill_valid,
    input logic [     MSHR_ID_WIDTH-1:0] fill_mshr_id,
    input logic                          data_ready_valid,
    input logic [        SqPosWidth-1:0] data_ready_sq_pos,
    input logic                          addr_ready_valid,
    input logic [        SqPosWidth-1:0] addr_ready_sq_pos,
    input logic [        SqPosWidth-1:0] sq_head,

    input logic [LQ_ENTRIES-1:0] first_onehot,
    input logic                  pipe0_held,
    input logic [LQ_ENTRIES-1:0] pick0_onehot
);

  // Cycles from a wake event until the load is ready again
  localparam int ReadyBound = 1;

  localparam logic [1:0] KindReady = 2'd0;
  localparam logic [1:0] KindTlb = 2'd1;
  localparam logic [1:0] KindFill = 2'd2;
  localparam logic [1:0] KindStore = 2'd3;

  function automatic logic sq_gone(input logic [SqPosWidth-1:0] pos,
                                   input logic [SqPosWidth-1:0] head);
    return position_older(QUEUE_POS_MAX_WIDTH'(pos), QUEUE_POS_MAX_WIDTH'(head), SqPosWidth - 1);
  endfunction

  function automatic logic [1:0] kind_of(input logic [LOAD_OUTCOME_WIDTH-1:0] outcome);
    unique case (load_outcome_e'(outcome))
      OUTCOME_TLB_MISS: return KindTlb;
      OUTCOME_L1_MISS: return KindFill;
      OUTCOME_FWD_WAIT, OUTCOME_DEPENDENCE: return KindStore;
      default: return KindReady;
    endcase
  endfunction

  function automatic logic kind_checked(input logic [LOAD_OUTCOME_WIDTH-1:0] outcome);
    unique case (load_outcome_e'(outcome))
      OUTCOME_BANK_CONFLICT, OUTCOME_SPLIT, OUTCOME_CANCELLED,
      OUTCOME_TLB_MISS, OUTCOME_L1_MISS, OUTCOME_FWD_WAIT, OUTCOME_DEPENDENCE:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Keep the wake events of the previous cycle, the pass's DATA stage
  logic                          tlb_wake_q;
  logic [DTLB_MISS_ID_WIDTH-1:0] tlb_wake_id_q;
  logic                          fill_wake_q;
  logic [     MSHR_ID_WIDTH-1:0] fill_wake_id_q;
  logic                          data_wake_q;
  logic [        SqPosWidth-1:0] data_wake_pos_q;
  logic                          addr_wake_q;
  logic [        SqPosWidth-1:0] addr_wake_pos_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      tlb_wake_q  <= 1'b0;
      fill_wake_q <= 1'b0;
      data_wake_q <= 1'b0;
      addr_wake_q <= 1'b0;
    end else begin
      tlb_wake_q  <= tlb_refill_valid;
      fill_wake_q <= fill_valid;
      data_wake_q <= data_ready_valid;
      addr_wake_q <= addr_ready_valid;
    end
    tlb_wake_id_q   <= tlb_refill_id;
    fill_wake_id_q  <= fill_mshr_id;
    data_wake_pos_q <= data_ready_sq_pos;
    addr_wake_pos_q <= addr_ready_sq_pos;
  end

  function automatic logic woken_now(input logic [1:0] kind, input logic [MSHR_ID_WIDTH-1:0] id,
                                     input logic any, input logic [SqPosWidth-1:0] sq_pos);
    unique case (kind)
      KindTlb: return tlb_refill_valid && (any || tlb_refill_id == id[DTLB_MISS_ID_WIDTH-1:0]);
      KindFill: return fill_valid && fill_mshr_id == id;
      KindStore:
      return (data_ready_valid && data_ready_sq_pos == sq_pos) ||
          (addr_ready_valid && addr_ready_sq_pos == sq_pos) || sq_gone(
          sq_pos, sq_head
      );
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic woken_before(input logic [1:0] kind, input logic [MSHR_ID_WIDTH-1:0] id,
                                        input logic any, input logic [SqPosWidth-1:0] sq_pos);
    unique case (kind)
      KindTlb: return tlb_wake_q && (any || tlb_wake_id_q == id[DTLB_MISS_ID_WIDTH-1:0]);
      KindFill: return fill_wake_q && fill_wake_id_q == id;
      KindStore:
      return (data_wake_q && data_wake_pos_q == sq_pos) ||
          (addr_wake_q && addr_wake_pos_q == sq_pos);
      default: return 1'b1;
    endcase
  endfunction

  // Record each plain pass's wait and whether its wake has come, in the pass's cycle, in its
  // DATA stage or later. Split loads report their first part a cycle later and are not tracked.
  logic [LQ_ENTRIES-1:0]                    waiting_q;
  logic [LQ_ENTRIES-1:0]                    woken_q;
  logic [LQ_ENTRIES-1:0][              1:0] kind_q;
  logic [LQ_ENTRIES-1:0][MSHR_ID_WIDTH-1:0] id_q;
  logic [LQ_ENTRIES-1:0]                    any_q;
  logic [LQ_ENTRIES-1:0][   SqPosWidth-1:0] sq_pos_q;
  logic [LQ_ENTRIES-1:0][              3:0] woken_cycles;
  logic [LQ_ENTRIES-1:0][              4:0] replays;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      logic                     pass;
      logic [              1:0] kind;
      logic                     checked;
      logic [MSHR_ID_WIDTH-1:0] id;
      logic                     any;
      logic [   SqPosWidth-1:0] sq_pos;
      pass = 1'b0;
      kind = KindReady;
      checked = 1'b0;
      id = '0;
      any = 1'b0;
      sq_pos = '0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (wb_valid[p] && wb_lq_index[p] == LqIndexWidth'(entry)) begin
          pass = 1'b1;
          kind = kind_of(wb_outcome[p]);
          checked = kind_checked(wb_outcome[p]) && !wb_split[p];
          id = wb_wait_id[p];
          any = wb_wait_any[p];
          sq_pos = wb_wait_sq_pos[p];
        end
      end

      if (rst || alloc_hit[entry] || kill[entry] || commit_hit[entry]) begin
        waiting_q[entry] <= 1'b0;
        woken_q[entry]   <= 1'b0;
      end else if (pass) begin
        waiting_q[entry] <= checked;
        woken_q[entry] <= checked && (woken_now(
            kind, id, any, sq_pos
        ) || woken_before(
            kind, id, any, sq_pos
        ));
      end else if (entry_ready[entry] || entry_free[entry]) begin
        waiting_q[entry] <= 1'b0;
        woken_q[entry]   <= 1'b0;
      end else if (waiting_q[entry] && woken_now(
              kind_q[entry], id_q[entry], any_q[entry], sq_pos_q[entry]
          )) begin
        woken_q[entry] <= 1'b1;
      end
      if (pass) begin
        kind_q[entry]   <= kind;
        id_q[entry]     <= id;
        any_q[entry]    <= any;
        sq_pos_q[entry] <= sq_pos;
      end

      if (rst || !woken_q[entry] || entry_ready[entry] || entry_free[entry])
        woken_cycles[entry] <= '0;
      else if (woken_cycles[entry] != 4'hf) woken_cycles[entry] <= woken_cycles[entry] + 1'b1;

      if (rst || alloc_hit[entry]) begin
        replays[entry] <= '0;
      end else if (replays[entry] != 5'h1f) begin
        replays[entry] <= replays[entry] + 5'(
            (replay_valid[0] && replay_index[0] == LqIndexWidth'(entry)) +
            (replay_valid[1] && replay_index[1] == LqIndexWidth'(entry)));
      end
    end
  end

  for (genvar entry = 0; entry < LQ_ENTRIES; entry++) begin : g_entry
    a_ready_after_wake :
    assert property (@(posedge clk) disable iff (rst) woken_cycles[entry] < 4'(ReadyBound))
    else $error("flg_lq: entry %0d not ready %0d cycles after its wake", entry, ReadyBound);

    a_starved :
    assert property (@(posedge clk) disable iff (rst)
        !entry_free[entry] && replays[entry] > 5'(REPLAY_STARVE_LIMIT) |-> entry_starved[entry])
    else $error("flg_lq: entry %0d replayed %0d times and not starved", entry, replays[entry]);

    a_starved_urgent :
    assert property (@(posedge clk) disable iff (rst)
        entry_starved[entry] && first_onehot[entry] && !pipe0_held |-> pick0_onehot[entry])
    else $error("flg_lq: starved entry %0d is the oldest ready load but not sent to pipe 0", entry);
  end

endmodule

bind flg_lq flg_lq_wake_checker #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES)
) u_wake_checker (
    .clk              (clk),
    .rst              (rst),
    .alloc_hit        (alloc_hit),
    .kill             (kill),
    .commit_hit       (commit_hit),
    .entry_free       (entry_free),
    .entry_ready      (entry_ready),
    .entry_starved    (entry_starved),
    .wb_valid         (wb_valid),
    .wb_lq_index      (wb_lq_index),
    .wb_outcome       (wb_outcome),
    .wb_wait_id       (wb_wait_id),
    .wb_wait_any      (wb_wait_any),
    .wb_wait_sq_pos   (wb_wait_sq_pos),
    .wb_split         ({pipe1.wb_split, pipe0.wb_split}),
    .replay_valid     (replay_valid),
    .replay_index     (replay_index),
    .tlb_refill_valid (wake.tlb_refill_valid),
    .tlb_refill_id    (wake.tlb_refill_id),
    .fill_valid       (wake.fill_valid),
    .fill_mshr_id     (wake.fill_mshr_id),
    .data_ready_valid (order.data_ready_valid),
    .data_ready_sq_pos(order.data_ready_sq_pos),
    .addr_ready_valid (order.addr_ready_valid),
    .addr_ready_sq_pos(order.addr_ready_sq_pos),
    .sq_head          (order.sq_head),
    .first_onehot     (u_replay.first_onehot),
    .pipe0_held       (u_replay.hold_q[0]),
    .pick0_onehot     (pick_onehot[0])
);
