// L1 line state, locks and replacement

module flg_dcache_state
  import flg_pkg::*;
#(
    parameter int L1_WAYS = 8
) (
    input logic clk,
    input logic rst,

    // Store write turns E into M
    input logic                 dirty_valid,
    input logic [SET_WIDTH-1:0] dirty_set,
    input logic [WAY_WIDTH-1:0] dirty_way,

    // Victim taken for a fill
    input logic                 take_valid,
    input logic [SET_WIDTH-1:0] take_set,
    input logic [WAY_WIDTH-1:0] take_way,

    // State and lock write from miss handling
    input logic                 update_valid,
    input logic [SET_WIDTH-1:0] update_set,
    input logic [WAY_WIDTH-1:0] update_way,
    input logic                 update_write_state,
    input logic [          2:0] update_state,
    input logic                 update_lock_set,
    input logic                 update_lock_clear,

    // Replacement touches: load pipe 0, load pipe 1, fill
    input logic [2:0]                touch_valid,
    input logic [2:0][SET_WIDTH-1:0] touch_set,
    input logic [2:0][WAY_WIDTH-1:0] touch_way,

    // Victim choice
    input  logic [SET_WIDTH-1:0] victim_set,
    input  logic [  L1_WAYS-1:0] victim_exclude,
    output logic                 victim_found,
    output logic [WAY_WIDTH-1:0] victim_way,

    // States and locks of the victim set's ways one cycle on, for the victim take
    output logic [L1_WAYS-1:0][2:0] victim_row_state,
    output logic [L1_WAYS-1:0]      victim_row_lock,

    output logic [L1_SETS-1:0][L1_WAYS-1:0][2:0] line_state,
    output logic [L1_SETS-1:0][L1_WAYS-1:0]      line_lock
);

  // Give a line's state and lock after this cycle's writes
  // The state write wins over a victim take, and a take over a store's E to M.
  function automatic logic [2:0] next_state(input logic [2:0] state, input logic update,
                                            input logic take, input logic dirty);
    if (update && update_write_state) return update_state;
    if (take) return LINE_FILLING;
    if (dirty && state == LINE_EXCLUSIVE) return LINE_MODIFIED;
    return state;
  endfunction

  function automatic logic next_lock(input logic lock, input logic update);
    if (update && update_lock_set) return 1'b1;
    if (update && update_lock_clear) return 1'b0;
    return lock;
  endfunction

  logic [  L1_WAYS-1:0]      invalid_ways;
  logic                      invalid_found;
  logic [WAY_WIDTH-1:0]      invalid_way;
  logic                      tree_found;
  logic [WAY_WIDTH-1:0]      tree_way;
  logic [  L1_SETS-1:0]      victim_rows;
  logic [  L1_WAYS-1:0][2:0] victim_states;
  logic [  L1_WAYS-1:0]      victim_locks;

  // Update state and lock flops
  for (genvar set = 0; set < L1_SETS; set++) begin : g_set
    for (genvar way = 0; way < L1_WAYS; way++) begin : g_way
      logic hit_dirty;
      logic hit_take;
      logic hit_update;

      assign hit_dirty = dirty_valid && dirty_set == SET_WIDTH'(set) &&
          dirty_way == WAY_WIDTH'(way);
      assign hit_take = take_valid && take_set == SET_WIDTH'(set) && take_way == WAY_WIDTH'(way);
      assign hit_update = update_valid && update_set == SET_WIDTH'(set) &&
          update_way == WAY_WIDTH'(way);

      always_ff @(posedge clk) begin
        if (rst) line_state[set][way] <= LINE_INVALID;
        else
          line_state[set][way] <= next_state(line_state[set][way], hit_update, hit_take, hit_dirty);
      end

      always_ff @(posedge clk) begin
        if (rst) line_lock[set][way] <= 1'b0;
        else line_lock[set][way] <= next_lock(line_lock[set][way], hit_update);
      end
    end
  end

  // Read the victim set's row through a one-hot set select
  // An AND-OR over the decoded set maps faster in ABC than a binary mux across 128 rows of
  // state flops.
  always_comb begin
    for (int set = 0; set < L1_SETS; set++) begin
      victim_rows[set] = victim_set == SET_WIDTH'(set);
    end
  end

  for (genvar way = 0; way < L1_WAYS; way++) begin : g_victim_read
    logic [2:0][L1_SETS-1:0] state_columns;
    logic [L1_SETS-1:0] lock_column;

    for (genvar set = 0; set < L1_SETS; set++) begin : g_column
      assign state_columns[0][set] = line_state[set][way][0];
      assign state_columns[1][set] = line_state[set][way][1];
      assign state_columns[2][set] = line_state[set][way][2];
      assign lock_column[set]      = line_lock[set][way];
    end

    assign victim_states[way][0] = |(state_columns[0] & victim_rows);
    assign victim_states[way][1] = |(state_columns[1] & victim_rows);
    assign victim_states[way][2] = |(state_columns[2] & victim_rows);
    assign victim_locks[way]     = |(lock_column & victim_rows);
  end

  // Register the victim set's row as the writes of this cycle leave it
  // The victim take compares its choice with this row instead of reading the state flops
  // through a set and way mux, which would sit between the choice and the take.
  always_ff @(posedge clk) begin
    for (int way = 0; way < L1_WAYS; way++) begin
      logic row_update;
      logic row_take;
      logic row_dirty;
      row_update = update_valid && update_set == victim_set && update_way == WAY_WIDTH'(way);
      row_take   = take_valid && take_set == victim_set && take_way == WAY_WIDTH'(way);
      row_dirty  = dirty_valid && dirty_set == victim_set && dirty_way == WAY_WIDTH'(way);
      victim_row_state[way] <= next_state(victim_states[way], row_update, row_take, row_dirty);
      victim_row_lock[way]  <= next_lock(victim_locks[way], row_update);
    end
  end

  // Prefer an invalid way
  always_comb begin
    invalid_found = 1'b0;
    invalid_way   = '0;
    for (int way = 0; way < L1_WAYS; way++) begin
      invalid_ways[way] = victim_states[way] == LINE_INVALID && !victim_exclude[way];
    end
    for (int way = L1_WAYS - 1; way >= 0; way--) begin
      if (invalid_ways[way]) begin
        invalid_found = 1'b1;
        invalid_way   = WAY_WIDTH'(way);
      end
    end
  end

  flg_plru #(
      .WAYS       (L1_WAYS),
      .SETS       (L1_SETS),
      .TOUCH_PORTS(3)
  ) u_plru (
      .clk           (clk),
      .rst           (rst),
      .touch_valid   (touch_valid),
      .touch_set     (touch_set),
      .touch_way     (touch_way),
      .victim_set    (victim_set),
      .victim_exclude(victim_exclude),
      .victim_found  (tree_found),
      .victim_way    (tree_way)
  );

  assign victim_found = tree_found;
  assign victim_way   = invalid_found ? invalid_way : tree_way;

endmodule
