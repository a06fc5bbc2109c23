// L1 line state checker

module flg_dcache_state_checker
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8
) (
    input logic clk,
    input logic rst,

    input logic                 dirty_valid,
    input logic [SET_WIDTH-1:0] dirty_set,
    input logic [WAY_WIDTH-1:0] dirty_way,
    input logic                 update_valid,
    input logic [SET_WIDTH-1:0] update_set,
    input logic [WAY_WIDTH-1:0] update_way,
    input logic                 update_write_state,
    input logic [          2:0] update_state,

    input logic [SET_WIDTH-1:0]      victim_set,
    input logic [  L1_WAYS-1:0][2:0] victim_row_state,
    input logic [  L1_WAYS-1:0]      victim_row_lock,

    input logic [L1_SETS-1:0][L1_WAYS-1:0][2:0] line_state,
    input logic [L1_SETS-1:0][L1_WAYS-1:0]      line_lock
);

  // Note last cycle's states and the writes that reached them
  logic [  L1_SETS-1:0][L1_WAYS-1:0][2:0] state_q;
  logic                                   started_q;
  logic                                   dirty_valid_q;
  logic [SET_WIDTH-1:0]                   dirty_set_q;
  logic [WAY_WIDTH-1:0]                   dirty_way_q;
  logic                                   grant_valid_q;
  logic [SET_WIDTH-1:0]                   grant_set_q;
  logic [WAY_WIDTH-1:0]                   grant_way_q;

  always_ff @(posedge clk) begin
    started_q     <= !rst;
    state_q       <= line_state;
    dirty_valid_q <= dirty_valid;
    dirty_set_q   <= dirty_set;
    dirty_way_q   <= dirty_way;
    grant_valid_q <= update_valid && update_write_state && update_state == LINE_MODIFIED;
    grant_set_q   <= update_set;
    grant_way_q   <= update_way;
  end

  // Find a line that became M without a store write in E or a state write of M
  logic bad_entry;

  always_comb begin
    bad_entry = 1'b0;
    for (int set = 0; set < L1_SETS; set++) begin
      for (int way = 0; way < L1_WAYS; way++) begin
        if (state_q[set][way] != LINE_MODIFIED && line_state[set][way] == LINE_MODIFIED &&
            !(dirty_valid_q && dirty_set_q == SET_WIDTH'(set) && dirty_way_q == WAY_WIDTH'(way) &&
              state_q[set][way] == LINE_EXCLUSIVE) &&
            !(grant_valid_q && grant_set_q == SET_WIDTH'(set) && grant_way_q == WAY_WIDTH'(way)))
          bad_entry = 1'b1;
      end
    end
  end

  a_m_from_e_or_grant :
  assert property (@(posedge clk) disable iff (rst) started_q |-> !bad_entry)
  else $error("L1 line became M without a store write in E or a state write of M");

  // The victim row holds the flops of last cycle's victim set
  logic [SET_WIDTH-1:0] victim_set_q;

  always_ff @(posedge clk) begin
    victim_set_q <= victim_set;
  end

  a_victim_row_current :
  assert property (@(posedge clk) disable iff (rst) started_q |->
      victim_row_state == line_state[victim_set_q] && victim_row_lock == line_lock[victim_set_q])
  else $error("L1 victim row differs from the line state of its set");

endmodule

bind flg_dcache_state flg_dcache_state_checker #(
    .L1_WAYS(L1_WAYS)
) u_state_checker (
    .clk               (clk),
    .rst               (rst),
    .dirty_valid       (dirty_valid),
    .dirty_set         (dirty_set),
    .dirty_way         (dirty_way),
    .update_valid      (update_valid),
    .update_set        (update_set),
    .update_way        (update_way),
    .update_write_state(update_write_state),
    .update_state      (update_state),
    .victim_set        (victim_set),
    .victim_row_state  (victim_row_state),
    .victim_row_lock   (victim_row_lock),
    .line_state        (line_state),
    .line_lock         (line_lock)
);
