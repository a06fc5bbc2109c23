// Split load part combine

module flg_split_load
  import flg_pkg::*;
#(
    parameter  int SQ_ENTRIES = 48,
    localparam int SqPosWidth = $clog2(SQ_ENTRIES) + 1
) (
    input logic clk,
    input logic rst,

    // Either part in the WB stage, or the first part's word after a re-read
    input logic                               first_valid,
    input logic                               first_word_valid,
    input logic                               second_valid,
    input logic                               discard,
    input logic                               first_conflict,
    input logic                               mispredict,
    input load_outcome_e                      outcome,
    input logic          [   CAUSE_WIDTH-1:0] cause,
    input logic          [ MSHR_ID_WIDTH-1:0] wait_id,
    input logic                               wait_any,
    input logic          [    SqPosWidth-1:0] wait_sq_pos,
    input logic                               checked,
    input logic          [BYTES_PER_WORD-1:0] fwd_mask,
    input logic          [    WORD_WIDTH-1:0] fwd_data,
    input logic          [    WORD_WIDTH-1:0] l1_word,
    input logic          [      PA_WIDTH-1:0] pa,
    input logic          [BYTES_PER_WORD-1:0] byte_mask,
    input logic          [      VA_WIDTH-1:0] va,
    input logic                               alias_flip,
    input logic          [    SIZE_WIDTH-1:0] size,
    input logic                               is_unsigned,

    // Whole access, in the second part's WB stage
    output load_outcome_e                      result_outcome,
    output logic          [   CAUSE_WIDTH-1:0] result_cause,
    output logic          [      VA_WIDTH-1:0] result_tval,
    output logic          [ MSHR_ID_WIDTH-1:0] result_wait_id,
    output logic                               result_wait_any,
    output logic          [    SqPosWidth-1:0] result_wait_sq_pos,
    output logic                               result_wait_second,
    output logic                               result_checked,
    output logic          [          XLEN-1:0] result_value,
    output logic                               result_mispredict,
    output logic          [      VA_WIDTH-1:0] first_va,
    output logic          [      PA_WIDTH-1:0] first_pa,
    output logic          [BYTES_PER_WORD-1:0] first_byte_mask,
    output logic                               first_alias_flip,

    // First part, held for the store-address search
    output logic first_held_done
);

  localparam int ByteOffsetWidth = $clog2(BYTES_PER_WORD);

  logic                               held_valid_q;
  load_outcome_e                      held_outcome_q;
  logic          [   CAUSE_WIDTH-1:0] held_cause_q;
  logic          [ MSHR_ID_WIDTH-1:0] held_wait_id_q;
  logic                               held_wait_any_q;
  logic          [    SqPosWidth-1:0] held_wait_sq_pos_q;
  logic                               held_checked_q;
  logic          [    WORD_WIDTH-1:0] held_word_q;
  logic          [      PA_WIDTH-1:0] held_pa_q;
  logic          [BYTES_PER_WORD-1:0] held_byte_mask_q;
  logic          [      VA_WIDTH-1:0] held_va_q;
  logic                               held_alias_flip_q;
  logic                               held_mispredict_q;

  load_outcome_e                      held_outcome;
  logic          [    WORD_WIDTH-1:0] merged_word;
  logic          [  2*WORD_WIDTH-1:0] pair_word;
  logic          [    WORD_WIDTH-1:0] shifted_word;
  logic                               held_done;

  // Merge forwarded bytes over the L1 word
  always_comb begin
    for (int i = 0; i < BYTES_PER_WORD; i++) begin
      merged_word[8*i+:8] = fwd_mask[i] ? fwd_data[8*i+:8] : l1_word[8*i+:8];
    end
  end

  // Hold the first part until the second part reaches WB. After a way
  // mispredict its word arrives a cycle later, from the re-read.
  always_ff @(posedge clk) begin
    if (rst) held_valid_q <= 1'b0;
    else if (first_valid) held_valid_q <= 1'b1;
    else if (second_valid || discard) held_valid_q <= 1'b0;
  end

  // A store that resolves over a finished first part makes the whole load replay
  assign held_outcome = first_conflict && held_outcome_q == OUTCOME_DONE ? OUTCOME_CANCELLED :
      held_outcome_q;

  always_ff @(posedge clk) begin
    if (first_valid) begin
      held_outcome_q     <= outcome;
      held_cause_q       <= cause;
      held_wait_id_q     <= wait_id;
      held_wait_any_q    <= wait_any;
      held_wait_sq_pos_q <= wait_sq_pos;
      held_checked_q     <= checked;
      held_pa_q          <= pa;
      held_byte_mask_q   <= byte_mask;
      held_va_q          <= va;
      held_alias_flip_q  <= alias_flip;
      held_mispredict_q  <= mispredict;
    end else if (first_conflict) begin
      held_outcome_q <= held_outcome;
    end
    if (first_valid || first_word_valid) held_word_q <= merged_word;
  end

  assign held_done = held_valid_q && held_outcome == OUTCOME_DONE;
  assign first_held_done = held_done;
  assign result_mispredict = (held_valid_q && held_mispredict_q) || mispredict;

  // Report the first part's fault, then the second part's once the first part
  // is known to pass its checks. Otherwise the first part that did not finish
  // names what the load waits for.
  always_comb begin
    result_outcome     = outcome;
    result_cause       = cause;
    result_tval        = va;
    result_wait_id     = wait_id;
    result_wait_any    = wait_any;
    result_wait_sq_pos = wait_sq_pos;
    result_wait_second = 1'b1;
    if (!held_valid_q) begin
      result_outcome = OUTCOME_CANCELLED;
    end else if (held_outcome == OUTCOME_FAULT || !held_checked_q ||
                 (!held_done && outcome != OUTCOME_FAULT)) begin
      result_outcome     = held_outcome;
      result_cause       = held_cause_q;
      result_tval        = held_va_q;
      result_wait_id     = held_wait_id_q;
      result_wait_any    = held_wait_any_q;
      result_wait_sq_pos = held_wait_sq_pos_q;
      result_wait_second = 1'b0;
    end
  end

  assign result_checked = held_valid_q && held_checked_q && checked;
  assign first_va = held_va_q;
  assign first_pa = held_pa_q;
  assign first_byte_mask = held_byte_mask_q;
  assign first_alias_flip = held_alias_flip_q;

  // Shift the two words down to the access and extend
  assign pair_word = {merged_word, held_word_q};
  assign shifted_word = WORD_WIDTH'(pair_word >> {held_va_q[ByteOffsetWidth-1:0], 3'b000});

  always_comb begin
    unique case (size)
      SIZE_BYTE: result_value = {{(XLEN - 8) {!is_unsigned && shifted_word[7]}}, shifted_word[7:0]};
      SIZE_HALF:
      result_value = {{(XLEN - 16) {!is_unsigned && shifted_word[15]}}, shifted_word[15:0]};
      SIZE_WORD:
      result_value = {{(XLEN - 32) {!is_unsigned && shifted_word[31]}}, shifted_word[31:0]};
      default: result_value = shifted_word;
    endcase
  end

endmodule
