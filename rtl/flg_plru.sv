// Tree pseudo-LRU per set

module flg_plru
  import flg_pkg::*;
#(
    parameter int WAYS = 8,
    parameter int SETS = L1_SETS,
    parameter int TOUCH_PORTS = 3,
    localparam int Levels = $clog2(WAYS),
    localparam int SetWidth = $clog2(SETS)
) (
    input  logic                                  clk,
    input  logic                                  rst,
    input  logic [TOUCH_PORTS-1:0]                touch_valid,
    input  logic [TOUCH_PORTS-1:0][ SetWidth-1:0] touch_set,
    input  logic [TOUCH_PORTS-1:0][WAY_WIDTH-1:0] touch_way,
    input  logic [   SetWidth-1:0]                victim_set,
    input  logic [       WAYS-1:0]                victim_exclude,
    output logic                                  victim_found,
    output logic [  WAY_WIDTH-1:0]                victim_way
);

  // Node n of the tree (1 is the root) is kept in bit n-1, and a set bit points right
  logic [SETS-1:0][WAYS-2:0] tree_q;
  logic [SETS-1:0][WAYS-2:0] tree_next;
  logic [SETS-1:0]           tree_enable;

  function automatic logic [WAYS-2:0] touch(input logic [WAYS-2:0] bits,
                                            input logic [WAY_WIDTH-1:0] way);
    logic [WAYS-2:0] result;
    int node;
    result = bits;
    node   = 1;
    for (int level = Levels - 1; level >= 0; level--) begin
      result[node-1] = !way[level];
      node = 2 * node + int'(way[level]);
    end
    return result;
  endfunction

  // Apply the touches to each set in port order
  // Each set picks out its own touches, so no port reads or writes the tree array at a
  // variable index.
  for (genvar set = 0; set < SETS; set++) begin : g_set
    always_comb begin
      tree_next[set]   = tree_q[set];
      tree_enable[set] = 1'b0;
      for (int port = 0; port < TOUCH_PORTS; port++) begin
        if (touch_valid[port] && touch_set[port] == SetWidth'(set)) begin
          tree_next[set]   = touch(tree_next[set], touch_way[port]);
          tree_enable[set] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst) tree_q[set] <= '0;
      else if (tree_enable[set]) tree_q[set] <= tree_next[set];
    end
  end

  // Walk the tree, turning away from a subtree whose ways are all excluded
  always_comb begin
    logic [WAYS-2:0] bits;
    int node;
    int base;
    int span;
    logic left_free;
    logic right_free;
    logic go_right;
    bits = tree_q[victim_set];
    node = 1;
    base = 0;
    for (int level = Levels - 1; level >= 0; level--) begin
      span       = 1 << level;
      left_free  = 1'b0;
      right_free = 1'b0;
      for (int way = 0; way < WAYS; way++) begin
        if (!victim_exclude[way] && way >= base && way < base + span) left_free = 1'b1;
        if (!victim_exclude[way] && way >= base + span && way < base + 2 * span) right_free = 1'b1;
      end
      go_right = (bits[node-1] && right_free) || !left_free;
      if (go_right) base = base + span;
      node = 2 * node + int'(go_right);
    end
    victim_way   = WAY_WIDTH'(base);
    victim_found = !(&victim_exclude);
  end

endmodule
