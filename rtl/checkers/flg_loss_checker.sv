// Load loss notice checker

module flg_loss_checker
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8
) (
    input logic clk,
    input logic rst,

    input logic [L1_SETS-1:0][L1_WAYS-1:0][2:0] line_state,

    // Tag writes of the miss handling
    input logic                 tag_write,
    input logic [SET_WIDTH-1:0] tag_write_set,
    input logic [WAY_WIDTH-1:0] tag_write_way,
    input logic [TAG_WIDTH-1:0] tag_write_ptag,

    // Notice to the load queue
    input logic                       load_lost_valid,
    input logic [LINE_ADDR_WIDTH-1:0] load_lost_line
);

  function automatic logic readable(input logic [2:0] state);
    return state == LINE_SHARED || state == LINE_EXCLUSIVE || state == LINE_MODIFIED;
  endfunction

  // Shadow the tags and the previous line states
  logic [L1_SETS-1:0][L1_WAYS-1:0][TAG_WIDTH-1:0] shadow_tag;
  logic [L1_SETS-1:0][L1_WAYS-1:0][          2:0] state_q;

  always_ff @(posedge clk) begin
    if (tag_write) shadow_tag[tag_write_set][tag_write_way] <= tag_write_ptag;
  end

  // Skip the first cycle after reset, in which reset has just cleared the states
  logic rst_q;

  always_ff @(posedge clk) begin
    state_q <= line_state;
    rst_q   <= rst;
  end

  // Find lines that became unreadable in the last state write
  int                         drop_count;
  logic [LINE_ADDR_WIDTH-1:0] drop_line;

  always_comb begin
    drop_count = 0;
    drop_line  = '0;
    for (int set = 0; set < L1_SETS; set++) begin
      for (int way = 0; way < L1_WAYS; way++) begin
        logic [SET_WIDTH-1:0] set_index;
        set_index = SET_WIDTH'(set);
        if (readable(state_q[set][way]) && !readable(line_state[set][way])) begin
          drop_count++;
          drop_line = {shadow_tag[set][way], set_index[SET_WIDTH-2:0]};
        end
      end
    end
  end

  // Every line that loads can no longer read is named to the load queue as the change shows
  a_drop_noticed :
  assert property (@(posedge clk) disable iff (rst || rst_q)
      drop_count != 0 |-> load_lost_valid && load_lost_line == drop_line)
  else $error("flg_loss_checker: line %h became unreadable without a load loss notice", drop_line);

  a_one_drop :
  assert property (@(posedge clk) disable iff (rst || rst_q) drop_count <= 1)
  else $error("flg_loss_checker: %0d lines became unreadable in one cycle", drop_count);

endmodule

bind flg_lsu flg_loss_checker #(
    .L1_WAYS(L1_WAYS)
) u_flg_loss_checker (
    .clk            (clk),
    .rst            (rst),
    .line_state     (u_dcache.u_state.line_state),
    .tag_write      (dc_fill.state_valid && dc_fill.state_ready && dc_fill.state_write_tag),
    .tag_write_set  (dc_fill.state_set),
    .tag_write_way  (dc_fill.state_way),
    .tag_write_ptag (dc_fill.state_ptag),
    .load_lost_valid(u_mshr.u_dc_arb.load_lost_valid),
    .load_lost_line (u_mshr.u_dc_arb.load_lost_line)
);
