// L1 line state proof

module flg_dcache_state_formal
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 4
) (
    input logic clk,
    input logic rst,

    input logic                 dirty_valid,
    input logic [SET_WIDTH-1:0] dirty_set,
    input logic [WAY_WIDTH-1:0] dirty_way,
    input logic                 take_valid,
    input logic [SET_WIDTH-1:0] take_set,
    input logic [WAY_WIDTH-1:0] take_way,
    input logic                 update_valid,
    input logic [SET_WIDTH-1:0] update_set,
    input logic [WAY_WIDTH-1:0] update_way,
    input logic                 update_write_state,
    input logic [          2:0] update_state,
    input logic                 update_lock_set,
    input logic                 update_lock_clear,

    input logic [          2:0]                touch_valid,
    input logic [          2:0][SET_WIDTH-1:0] touch_set,
    input logic [          2:0][WAY_WIDTH-1:0] touch_way,
    input logic [SET_WIDTH-1:0]                victim_set,
    input logic [  L1_WAYS-1:0]                victim_exclude
);

  logic                                   victim_found;
  logic [WAY_WIDTH-1:0]                   victim_way;
  logic [  L1_SETS-1:0][L1_WAYS-1:0][2:0] line_state;
  logic [  L1_SETS-1:0][L1_WAYS-1:0]      line_lock;

  flg_dcache_state #(
      .L1_WAYS(L1_WAYS)
  ) u_state (
      .clk               (clk),
      .rst               (rst),
      .dirty_valid       (dirty_valid),
      .dirty_set         (dirty_set),
      .dirty_way         (dirty_way),
      .take_valid        (take_valid),
      .take_set          (take_set),
      .take_way          (take_way),
      .update_valid      (update_valid),
      .update_set        (update_set),
      .update_way        (update_way),
      .update_write_state(update_write_state),
      .update_state      (update_state),
      .update_lock_set   (update_lock_set),
      .update_lock_clear (update_lock_clear),
      .touch_valid       (touch_valid),
      .touch_set         (touch_set),
      .touch_way         (touch_way),
      .victim_set        (victim_set),
      .victim_exclude    (victim_exclude),
      .victim_found      (victim_found),
      .victim_way        (victim_way),
      .line_state        (line_state),
      .line_lock         (line_lock)
  );

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Track one line place, chosen freely by the solver
  logic [SET_WIDTH-1:0] tracked_set;
  logic [WAY_WIDTH-1:0] tracked_way;

  always_ff @(posedge clk) begin
    tracked_set <= tracked_set;
    tracked_way <= tracked_way;
  end

  always_comb assume (tracked_way < WAY_WIDTH'(L1_WAYS));

  // Note what reached the tracked place last cycle
  logic [2:0] state_q;
  logic       dirty_hit_q;
  logic       grant_hit_q;
  logic       started_q;

  always_ff @(posedge clk) begin
    started_q <= started && !rst;
    state_q <= line_state[tracked_set][tracked_way];
    dirty_hit_q <= dirty_valid && dirty_set == tracked_set && dirty_way == tracked_way;
    grant_hit_q <= update_valid && update_write_state && update_state == LINE_MODIFIED &&
        update_set == tracked_set && update_way == tracked_way;
  end

  // A line becomes M only by a store write to it in E or by a state write of M from miss
  // handling, which follows a grant of M
  always_comb begin
    if (!rst && started_q && state_q != LINE_MODIFIED &&
        line_state[tracked_set][tracked_way] == LINE_MODIFIED)
      a_m_from_e_or_grant : assert ((dirty_hit_q && state_q == LINE_EXCLUSIVE) || grant_hit_q);
  end

endmodule
