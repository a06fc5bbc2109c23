// PMP check

module flg_pmp
  import flg_pkg::*;
(
    flg_pmp_if.check rules,

    input logic [WORD_ADDR_WIDTH-1:0] word,
    input logic [ BYTES_PER_WORD-1:0] byte_mask,
    input logic                       needs_read,
    input logic                       needs_write,

    output logic allowed
);

  localparam int UnitWidth = PA_WIDTH - 2;
  localparam int WordWidth = WORD_ADDR_WIDTH;
  localparam int HalfBytes = BYTES_PER_WORD / 2;

  logic                   touch_low;
  logic                   touch_high;

  logic [PMP_ENTRIES-1:0] match;
  logic [PMP_ENTRIES-1:0] grants;
  logic [PMP_ENTRIES-1:0] lower_match;

  assign touch_low  = |byte_mask[HalfBytes-1:0];
  assign touch_high = |byte_mask[BYTES_PER_WORD-1:HalfBytes];

  // Compare the word's two 4-byte units with each range. The bounds count
  // 4-byte units, so one compare of the word bits serves both halves.
  for (genvar i = 0; i < PMP_ENTRIES; i++) begin : g_rule
    logic [WordWidth-1:0] low_word;
    logic                 low_odd;
    logic [  WordWidth:0] high_word;
    logic                 high_odd;
    logic                 above_low;
    logic                 at_low;
    logic                 below_high;
    logic                 at_high;
    logic                 in_low_half;
    logic                 in_high_half;
    logic                 covers;
    logic                 permits;

    assign low_word = rules.rule_low[i][UnitWidth-1:1];
    assign low_odd = rules.rule_low[i][0];
    assign high_word = rules.rule_high[i][UnitWidth:1];
    assign high_odd = rules.rule_high[i][0];

    assign above_low = word > low_word;
    assign at_low = word == low_word;
    assign below_high = {1'b0, word} < high_word;
    assign at_high = {1'b0, word} == high_word;

    assign in_low_half = (above_low || (at_low && !low_odd)) && (below_high || (at_high && high_odd));
    assign in_high_half = (above_low || at_low) && below_high;

    assign match[i] = rules.rule_on[i] &&
        ((touch_low && in_low_half) || (touch_high && in_high_half));
    assign covers = (!touch_low || in_low_half) && (!touch_high || in_high_half);

    // Leave M mode unchecked by an unlocked entry
    assign permits = (rules.machine_mode && !rules.rule_locked[i]) ||
        ((!needs_read || rules.rule_read[i]) && (!needs_write || rules.rule_write[i]));
    assign grants[i] = covers && permits;
  end

  // Let the lowest-numbered match decide
  assign lower_match[0] = 1'b0;
  for (genvar i = 1; i < PMP_ENTRIES; i++) begin : g_lower
    assign lower_match[i] = |match[i-1:0];
  end

  assign allowed = (|(match & ~lower_match & grants)) || (!(|match) && rules.machine_mode);

endmodule
