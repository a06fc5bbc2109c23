// Load queue outcome and wake window

module flg_lq_outcome
  import flg_pkg::*;
#(
    parameter int SQ_ENTRIES = 48,
    localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1,
    localparam int Sources = LOAD_PIPES + 1
) (
    input logic clk,
    input logic rst,

    // Pass outcomes from the WB stages
    input logic [LOAD_PIPES-1:0][LOAD_OUTCOME_WIDTH-1:0] outcome,
    input logic [LOAD_PIPES-1:0][     MSHR_ID_WIDTH-1:0] wait_id,
    input logic [LOAD_PIPES-1:0]                         wait_any,
    input logic [LOAD_PIPES-1:0][        SqPosWidth-1:0] wait_sq_pos,

    // Hand-over answer
    input logic                     done_present,
    input logic [MSHR_ID_WIDTH-1:0] done_mshr_id,

    // Wake events
    input logic                          tlb_refill_valid,
    input logic [DTLB_MISS_ID_WIDTH-1:0] tlb_refill_id,
    input logic                          fill_valid,
    input logic [     MSHR_ID_WIDTH-1:0] fill_mshr_id,
    input logic                          fill_error,
    input logic                          fill_alias,
    input logic                          data_ready_valid,
    input logic [        SqPosWidth-1:0] data_ready_sq_pos,
    input logic                          addr_ready_valid,
    input logic [        SqPosWidth-1:0] addr_ready_sq_pos,
    input logic [        SqPosWidth-1:0] sq_head,

    // Resolved result, one per pipe and one for the hand-over
    output logic [Sources-1:0] complete,
    output logic [Sources-1:0] checked,
    output logic [Sources-1:0] ready,
    output logic [Sources-1:0] wait_tlb,
    output logic [Sources-1:0] wait_fill,
    output logic [Sources-1:0] wait_mshr,
    output logic [Sources-1:0] wait_store,
    output logic [Sources-1:0] wait_uncached,
    output logic [Sources-1:0] fault,
    output logic [Sources-1:0] alias_toggle
);

  // A split load reports its first part's wait a cycle later than a plain
  // load, so each window reaches one cycle further back.
  localparam int WakeHistory = 3;
  localparam int FillHistory = 2;
  localparam int HandoverSource = LOAD_PIPES;

  // Event windows, entry 0 is the current cycle
  logic [WakeHistory:0]                         tlb_window_valid;
  logic [WakeHistory:0][DTLB_MISS_ID_WIDTH-1:0] tlb_window_id;
  logic [FillHistory:0]                         fill_window_valid;
  logic [FillHistory:0][     MSHR_ID_WIDTH-1:0] fill_window_id;
  logic [FillHistory:0]                         fill_window_error;
  logic [FillHistory:0]                         fill_window_alias;
  logic [WakeHistory:0]                         store_window_valid;
  logic [WakeHistory:0][        SqPosWidth-1:0] store_window_pos;
  logic [WakeHistory:0]                         addr_window_valid;
  logic [WakeHistory:0][        SqPosWidth-1:0] addr_window_pos;

  assign tlb_window_valid[0] = tlb_refill_valid;
  assign tlb_window_id[0] = tlb_refill_id;
  assign fill_window_valid[0] = fill_valid;
  assign fill_window_id[0] = fill_mshr_id;
  assign fill_window_error[0] = fill_error;
  assign fill_window_alias[0] = fill_alias;
  assign store_window_valid[0] = data_ready_valid;
  assign store_window_pos[0] = data_ready_sq_pos;
  assign addr_window_valid[0] = addr_ready_valid;
  assign addr_window_pos[0] = addr_ready_sq_pos;

  // Keep recent wake events
  // A fill two cycles before WB came before the MSHR lookup of that pass, so
  // it belongs to an earlier use of the MSHR id and is not kept.
  always_ff @(posedge clk) begin
    if (rst) begin
      tlb_window_valid[WakeHistory:1]   <= '0;
      fill_window_valid[FillHistory:1]  <= '0;
      store_window_valid[WakeHistory:1] <= '0;
      addr_window_valid[WakeHistory:1]  <= '0;
    end else begin
      tlb_window_valid[WakeHistory:1]   <= tlb_window_valid[WakeHistory-1:0];
      fill_window_valid[FillHistory:1]  <= fill_window_valid[FillHistory-1:0];
      store_window_valid[WakeHistory:1] <= store_window_valid[WakeHistory-1:0];
      addr_window_valid[WakeHistory:1]  <= addr_window_valid[WakeHistory-1:0];
    end
  end

  always_ff @(posedge clk) begin
    tlb_window_id[WakeHistory:1] <= tlb_window_id[WakeHistory-1:0];
    fill_window_id[FillHistory:1] <= fill_window_id[FillHistory-1:0];
    fill_window_error[FillHistory:1] <= fill_window_error[FillHistory-1:0];
    fill_window_alias[FillHistory:1] <= fill_window_alias[FillHistory-1:0];
    store_window_pos[WakeHistory:1] <= store_window_pos[WakeHistory-1:0];
    addr_window_pos[WakeHistory:1] <= addr_window_pos[WakeHistory-1:0];
  end

  // Resolve each pass outcome and the hand-over answer
  always_comb begin
    for (int src = 0; src < Sources; src++) begin
      logic                     ready_now;
      logic                     seen;
      logic                     error_seen;
      logic                     alias_seen;
      logic [MSHR_ID_WIDTH-1:0] id;
      logic                     any;
      logic [   SqPosWidth-1:0] sq_pos;

      // Decode the outcome
      complete[src] = 1'b0;
      checked[src] = 1'b0;
      wait_tlb[src] = 1'b0;
      wait_fill[src] = 1'b0;
      wait_mshr[src] = 1'b0;
      wait_store[src] = 1'b0;
      wait_uncached[src] = 1'b0;
      alias_toggle[src] = 1'b0;
      ready_now = 1'b0;
      if (src < LOAD_PIPES) begin
        id = wait_id[src];
        any = wait_any[src];
        sq_pos = wait_sq_pos[src];
        unique case (load_outcome_e'(outcome[src]))
          OUTCOME_DONE: begin
            complete[src] = 1'b1;
            checked[src]  = 1'b1;
          end
          OUTCOME_FAULT: complete[src] = 1'b1;
          OUTCOME_TLB_MISS: wait_tlb[src] = 1'b1;
          OUTCOME_L1_MISS: wait_fill[src] = 1'b1;
          OUTCOME_NO_MSHR: wait_mshr[src] = 1'b1;
          OUTCOME_FWD_WAIT, OUTCOME_DEPENDENCE: wait_store[src] = 1'b1;
          OUTCOME_UNCACHED: wait_uncached[src] = 1'b1;
          default: ready_now = 1'b1;
        endcase
      end else begin
        id = done_mshr_id;
        any = 1'b0;
        sq_pos = '0;
        wait_fill[src] = !done_present;
        ready_now = done_present;
      end

      // Apply the wake window
      // A hand-over answer takes only a fill of this cycle, because the MSHR
      // it names may have been freed by a fill just before.
      seen = 1'b0;
      error_seen = 1'b0;
      alias_seen = 1'b0;
      for (int w = 0; w <= WakeHistory; w++) begin
        if (wait_tlb[src] && tlb_window_valid[w]
            && (any || tlb_window_id[w] == id[DTLB_MISS_ID_WIDTH-1:0])) begin
          seen = 1'b1;
        end
        if (wait_store[src] && store_window_valid[w] && store_window_pos[w] == sq_pos) begin
          seen = 1'b1;
        end
        if (wait_store[src] && addr_window_valid[w] && addr_window_pos[w] == sq_pos) begin
          seen = 1'b1;
        end
      end
      if (wait_store[src] && position_older(
              QUEUE_POS_MAX_WIDTH'(sq_pos), QUEUE_POS_MAX_WIDTH'(sq_head), SqPosWidth - 1
          )) begin
        seen = 1'b1;
      end
      for (int w = 0; w <= FillHistory; w++) begin
        if (wait_fill[src] && (src != HandoverSource || w == 0) && fill_window_valid[w]
            && fill_window_id[w] == id) begin
          seen = 1'b1;
          error_seen = error_seen | fill_window_error[w];
          alias_seen = alias_seen | fill_window_alias[w];
        end
      end

      ready[src] = !complete[src] && (ready_now || seen);
      fault[src] = ready[src] && error_seen;
      alias_toggle[src] = alias_toggle[src] ^ (ready[src] && alias_seen);
    end
  end

endmodule
