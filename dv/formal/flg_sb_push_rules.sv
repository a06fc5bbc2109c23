// Store buffer push rules

module flg_sb_push_rules
  import flg_pkg::*;
#(
    parameter bit ASSUME = 1'b0
) (
    input logic clk,
    input logic rst,

    input logic                       push_valid,
    input logic                       push_ready,
    input logic [WORD_ADDR_WIDTH-1:0] push_word,
    input logic [ BYTES_PER_WORD-1:0] push_byte_mask,
    input logic [     WORD_WIDTH-1:0] push_data,
    input logic                       push_uncached,

    input logic [WORD_ADDR_WIDTH-1:0] tracked_word,
    input logic [                2:0] tracked_byte,

    output logic       push_tracked,
    output logic [7:0] last_value
);

  // Leave values above the limit free for other agents' writes
  localparam logic [7:0] ValueLimit = 8'd200;

  logic [7:0] push_value;
  logic       push_formed;
  logic       push_numbered;

  assign push_tracked = push_valid && push_ready && push_word == tracked_word &&
      push_byte_mask[tracked_byte];
  assign push_value = push_data[8*tracked_byte+:8];

  // Remember the last value pushed to the tracked byte
  always_ff @(posedge clk) begin
    if (rst) last_value <= '0;
    else if (push_tracked) last_value <= push_value;
  end

  // Offer only cached stores with a byte, and number the stores to the tracked byte upwards
  assign push_formed   = !push_valid || (push_byte_mask != '0 && !push_uncached);
  assign push_numbered = !push_tracked || (push_value > last_value && push_value <= ValueLimit);

  if (ASSUME) begin : g_assume
    always_comb begin
      if (!rst) begin
        r_push_formed : assume (push_formed);
        r_push_numbered : assume (push_numbered);
      end
    end
  end else begin : g_assert
    always_comb begin
      if (!rst) begin
        r_push_formed : assert (push_formed);
        r_push_numbered : assert (push_numbered);
      end
    end
  end

endmodule
