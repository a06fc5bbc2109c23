// Discarded resolving store checker

module flg_resolve_flush_checker
  import flg_pkg::*;
#(
    parameter  int PIPE_INDEX   = 0,
    parameter  int LQ_ENTRIES   = 72,
    parameter  int SQ_ENTRIES   = 48,
    localparam int LqIndexWidth = $clog2(LQ_ENTRIES),
    localparam int LqPosWidth   = LqIndexWidth + 1,
    localparam int SqIndexWidth = $clog2(SQ_ENTRIES),
    localparam int SqPosWidth   = SqIndexWidth + 1
) (
    input logic clk,
    input logic rst,

    input logic                  flush_valid,
    input logic [LqPosWidth-1:0] flush_lq_tail,

    // Store shown to the pipe, and whether this cycle's flush keeps it
    input logic                  resolve_shown,
    input logic                  resolve_kept,
    input logic [SqPosWidth-1:0] resolve_pos,

    // Passes of one load pipe that can meet it
    input logic                  tlb_valid,
    input logic [LqPosWidth-1:0] tlb_pos,
    input logic [SqPosWidth-1:0] tlb_sq_tail,
    input logic                  data_valid,
    input logic [LqPosWidth-1:0] data_pos,
    input logic [SqPosWidth-1:0] data_sq_tail,
    input logic                  wb_valid,
    input logic [LqPosWidth-1:0] wb_pos,
    input logic [SqPosWidth-1:0] wb_sq_tail,
    input logic                  held_valid,
    input logic [LqPosWidth-1:0] held_pos,
    input logic [SqPosWidth-1:0] held_sq_tail
);

  function automatic logic meets(input logic valid, input logic [SqPosWidth-1:0] sq_tail);
    return valid && position_older(QUEUE_POS_MAX_WIDTH'(resolve_pos), QUEUE_POS_MAX_WIDTH'(sq_tail),
                                   SqIndexWidth);
  endfunction

  function automatic logic discarded(input logic [LqPosWidth-1:0] pos);
    return position_flushed(flush_valid, QUEUE_POS_MAX_WIDTH'(flush_lq_tail),
                            QUEUE_POS_MAX_WIDTH'(pos), LqIndexWidth);
  endfunction

  // A pass meets the store when the store is older than the load
  logic dropped;
  logic tlb_meets;
  logic data_meets;
  logic wb_meets;
  logic held_meets;

  assign dropped    = resolve_shown && !resolve_kept;
  assign tlb_meets  = dropped && meets(tlb_valid, tlb_sq_tail);
  assign data_meets = dropped && meets(data_valid, data_sq_tail);
  assign wb_meets   = dropped && meets(wb_valid, wb_sq_tail);
  assign held_meets = dropped && meets(held_valid, held_sq_tail);

  // The pipes see a resolving store before its flush check, so a store that the flush discards
  // must be older than no pass that the same flush keeps
  a_tlb_discarded :
  assert property (@(posedge clk) disable iff (rst) tlb_meets |-> discarded(tlb_pos))
  else $error("resolve flush: a discarded store is older than a kept TLB-stage load");

  a_data_discarded :
  assert property (@(posedge clk) disable iff (rst) data_meets |-> discarded(data_pos))
  else $error("resolve flush: a discarded store is older than a kept DATA-stage load");

  a_wb_discarded :
  assert property (@(posedge clk) disable iff (rst) wb_meets |-> discarded(wb_pos))
  else $error("resolve flush: a discarded store is older than a kept WB-stage load");

  a_held_discarded :
  assert property (@(posedge clk) disable iff (rst) held_meets |-> discarded(held_pos))
  else $error("resolve flush: a discarded store is older than a kept split first part");

  // Count the discarded stores shown to the pipe and the passes that met them
  int unsigned dropped_count;
  int unsigned met_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      dropped_count <= 0;
      met_count <= 0;
    end else if (dropped) begin
      dropped_count <= dropped_count + 1;
      if (tlb_meets || data_meets || wb_meets || held_meets) met_count <= met_count + 1;
    end
  end

  final
    $display(
        "resolve flush checker: %0d discarded stores shown to pipe %0d, %0d met a pass",
        dropped_count,
        PIPE_INDEX,
        met_count
    );

endmodule

bind flg_lsu flg_resolve_flush_checker #(
    .PIPE_INDEX(0),
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES)
) u_resolve_flush_checker0 (
    .clk          (clk),
    .rst          (rst),
    .flush_valid  (flush_valid),
    .flush_lq_tail(flush_lq_tail),
    .resolve_shown(u_sq.resolve_shown),
    .resolve_kept (u_sq.resolve_valid),
    .resolve_pos  (u_sq.resolve_pos),
    .tlb_valid    (u_load_pipe0.tlb_valid_q),
    .tlb_pos      (u_load_pipe0.tlb_info_q.pos),
    .tlb_sq_tail  (u_load_pipe0.tlb_sq_tail_q),
    .data_valid   (u_load_pipe0.data_valid_q),
    .data_pos     (u_load_pipe0.data_info_q.pos),
    .data_sq_tail (u_load_pipe0.data_sq_tail_q),
    .wb_valid     (u_load_pipe0.u_writeback.wb_stage_valid_q),
    .wb_pos       (u_load_pipe0.u_writeback.wb_info_q.pos),
    .wb_sq_tail   (u_load_pipe0.u_writeback.wb_sq_tail_q),
    .held_valid   (u_load_pipe0.u_writeback.u_split_load.held_valid_q),
    .held_pos     (u_load_pipe0.u_writeback.held_pos_q),
    .held_sq_tail (u_load_pipe0.u_writeback.held_sq_tail_q)
);

bind flg_lsu flg_resolve_flush_checker #(
    .PIPE_INDEX(1),
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES)
) u_resolve_flush_checker1 (
    .clk          (clk),
    .rst          (rst),
    .flush_valid  (flush_valid),
    .flush_lq_tail(flush_lq_tail),
    .resolve_shown(u_sq.resolve_shown),
    .resolve_kept (u_sq.resolve_valid),
    .resolve_pos  (u_sq.resolve_pos),
    .tlb_valid    (u_load_pipe1.tlb_valid_q),
    .tlb_pos      (u_load_pipe1.tlb_info_q.pos),
    .tlb_sq_tail  (u_load_pipe1.tlb_sq_tail_q),
    .data_valid   (u_load_pipe1.data_valid_q),
    .data_pos     (u_load_pipe1.data_info_q.pos),
    .data_sq_tail (u_load_pipe1.data_sq_tail_q),
    .wb_valid     (u_load_pipe1.u_writeback.wb_stage_valid_q),
    .wb_pos       (u_load_pipe1.u_writeback.wb_info_q.pos),
    .wb_sq_tail   (u_load_pipe1.u_writeback.wb_sq_tail_q),
    .held_valid   (u_load_pipe1.u_writeback.u_split_load.held_valid_q),
    .held_pos     (u_load_pipe1.u_writeback.held_pos_q),
    .held_sq_tail (u_load_pipe1.u_writeback.held_sq_tail_q)
);
