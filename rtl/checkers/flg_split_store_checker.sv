// Split store checker

module flg_split_store_checker #(
    parameter  int SQ_ENTRIES = 48,
    localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1
) (
    input logic clk,
    input logic rst,

    input logic                  flush_valid,
    input logic                  split_issue,
    input logic                  issue_ready,
    input logic                  second_pending,
    input logic                  third_first,
    input logic                  third_second,
    input logic [SqPosWidth-1:0] third_pos,
    input logic                  third_discarded,
    input logic                  first_part_valid,
    input logic                  done_valid,
    input logic                  done_second,
    input logic                  first_fault,
    input logic                  done_exception,
    input logic                  tval_first
);

  logic                  last_first_valid;
  logic [SqPosWidth-1:0] last_first_pos;

  always_ff @(posedge clk) begin
    if (rst) last_first_valid <= 1'b0;
    else if (third_first) last_first_valid <= 1'b1;
    else if (third_second) last_first_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (third_first) last_first_pos <= third_pos;
  end

  // Take the pipe for the cycle after the issue
  a_ready_low :
  assert property (@(posedge clk) disable iff (rst) split_issue && !flush_valid |=> second_pending && !issue_ready)
  else $error("split store: issue accepted in the cycle after a split store");

  // Resolve the second part right after its own first part
  a_parts_in_order :
  assert property (@(posedge clk) disable iff (rst)
      third_second && !third_discarded |-> last_first_valid && last_first_pos == third_pos)
  else $error("split store: second part without its first part ahead of it");

  // Complete once, from the second part, with the first part's fault first
  a_complete_once :
  assert property (@(posedge clk) disable iff (rst) !(first_part_valid && done_valid))
  else $error("split store: first part completed the store");

  a_first_fault_first :
  assert property (@(posedge clk) disable iff (rst)
      done_valid && done_second && first_fault |-> done_exception && tval_first)
  else $error("split store: first part's fault not reported");

endmodule

bind flg_sta_pipe flg_split_store_checker #(
    .SQ_ENTRIES(SQ_ENTRIES)
) u_split_store_checker (
    .clk             (clk),
    .rst             (rst),
    .flush_valid     (flush_valid),
    .split_issue     (issue_fire && ag_op.split),
    .issue_ready     (issue_ready),
    .second_pending  (second_pending_q),
    .third_first     (third_first),
    .third_second    (third_valid && third_op.second),
    .third_pos       (third_op.pos),
    .third_discarded (discarded(third_op.pos)),
    .first_part_valid(first_part_valid),
    .done_valid      (done_valid),
    .done_second     (fourth_second),
    .first_fault     (first_fault_q),
    .done_exception  (done_exception),
    .tval_first      (done_tval == first_va_q)
);
