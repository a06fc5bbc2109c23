// L1 load lookup

module flg_dcache_lookup
  import flg_pkg::*;
#(
    parameter  int L1_WAYS   = 8,
    localparam int TagCopies = 2
) (
    input logic clk,
    input logic rst,
    input logic waypred_enable,

    // AG stage grants
    input logic [LOAD_PIPES-1:0]                     ag_grant,
    input logic [LOAD_PIPES-1:0][     SET_WIDTH-1:0] ag_set,
    input logic [LOAD_PIPES-1:0][    BANK_WIDTH-1:0] ag_bank,
    input logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] ag_lanes,

    // Load pipe TLB and DATA stages
    input logic [LOAD_PIPES-1:0]                tlb_pipe_valid,
    input logic [LOAD_PIPES-1:0][ VA_WIDTH-1:0] tlb_va,
    input logic [LOAD_PIPES-1:0]                tlb_no_read,
    input logic [LOAD_PIPES-1:0]                data_pipe_valid,
    input logic [LOAD_PIPES-1:0][TAG_WIDTH-1:0] data_ptag,

    // Arrays and the tag write of this cycle
    input logic [      L1_SETS-1:0][  L1_WAYS-1:0][        2:0]                line_state,
    input logic [TAG_SET_BANKS-1:0][TagCopies-1:0][L1_WAYS-1:0][TAG_WIDTH-1:0] tag_rdata,
    input logic                                                                tag_write_grant,
    input logic [    SET_WIDTH-1:0]                                            tag_write_set,
    input logic [    WAY_WIDTH-1:0]                                            tag_write_way,

    // Way predictors
    input  logic [LOAD_PIPES-1:0]                                               predict_valid,
    input  logic [LOAD_PIPES-1:0][        WAY_WIDTH-1:0]                        predict_way,
    input  logic [LOAD_PIPES-1:0][          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] tlb_row,
    input  logic [LOAD_PIPES-1:0]                                               tlb_row_known,
    output logic [LOAD_PIPES-1:0][PARTIAL_TAG_WIDTH-1:0]                        tlb_hash,
    output logic [LOAD_PIPES-1:0][          L1_WAYS-1:0]                        tlb_ways_valid,

    // Mispredict training, one a cycle
    output logic                                                pred_train_valid,
    output logic [        SET_WIDTH-1:0]                        pred_train_set,
    output logic [        WAY_WIDTH-1:0]                        pred_train_way,
    output logic [PARTIAL_TAG_WIDTH-1:0]                        pred_train_hash,
    output logic [          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] pred_train_row,

    // TLB stage
    input  logic [LOAD_PIPES-1:0]                     tlb_bank_cancel,
    input  logic [LOAD_PIPES-1:0]                     tlb_read,
    output logic [LOAD_PIPES-1:0][     SET_WIDTH-1:0] tlb_set_q,
    output logic [LOAD_PIPES-1:0][    BANK_WIDTH-1:0] tlb_bank_q,
    output logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] tlb_lanes_q,
    output logic [LOAD_PIPES-1:0]                     tlb_live,
    output logic [LOAD_PIPES-1:0]                     tlb_wants_read,
    output logic [LOAD_PIPES-1:0]                     tlb_cancel,
    output logic                                      tlb_same_line,

    // DATA stage
    output logic [LOAD_PIPES-1:0][     SET_WIDTH-1:0] data_set_q,
    output logic [LOAD_PIPES-1:0][    BANK_WIDTH-1:0] data_bank_q,
    output logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] data_lanes_q,
    output logic [LOAD_PIPES-1:0]                     data_read_q,
    output logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] data_read_way_q,
    output logic [LOAD_PIPES-1:0]                     data_live,
    output logic [LOAD_PIPES-1:0][       L1_WAYS-1:0] data_hit_ways,
    output logic [LOAD_PIPES-1:0]                     data_hit,
    output logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] data_way,
    output logic [LOAD_PIPES-1:0][               2:0] data_state,
    output logic [LOAD_PIPES-1:0]                     data_mispredict
);
  localparam int SetBankWidth = $clog2(TAG_SET_BANKS);

  function automatic logic line_valid(input logic [2:0] state);
    return state == LINE_SHARED || state == LINE_EXCLUSIVE || state == LINE_MODIFIED;
  endfunction

  function automatic logic [2:0] state_at(input logic [L1_SETS-1:0][L1_WAYS-1:0][2:0] states,
                                          input logic [SET_WIDTH-1:0] set,
                                          input logic [WAY_WIDTH-1:0] way);
    logic [2:0] state;
    state = LINE_INVALID;
    for (int index = 0; index < L1_WAYS; index++) begin
      if (way == WAY_WIDTH'(index)) state = states[set][index];
    end
    return state;
  endfunction

  logic [LOAD_PIPES-1:0]                                               tlb_valid_q;
  logic [LOAD_PIPES-1:0][          L1_WAYS-1:0]                        tlb_stale;
  logic [LOAD_PIPES-1:0][          L1_WAYS-1:0][        TAG_WIDTH-1:0] data_tag_q;
  logic [LOAD_PIPES-1:0][          L1_WAYS-1:0]                        data_stale_q;
  logic [LOAD_PIPES-1:0]                                               data_valid_q;
  logic [LOAD_PIPES-1:0]                                               data_no_read_q;
  logic [LOAD_PIPES-1:0][PARTIAL_TAG_WIDTH-1:0]                        data_hash_q;
  logic [LOAD_PIPES-1:0][          L1_WAYS-1:0][PARTIAL_TAG_WIDTH-1:0] data_row_q;
  logic [LOAD_PIPES-1:0]                                               data_row_known_q;
  logic [LOAD_PIPES-1:0]                                               train_pipe;

  // TLB stage: register the AG grant
  always_ff @(posedge clk) begin
    if (rst) tlb_valid_q <= '0;
    else tlb_valid_q <= ag_grant;
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
    always_ff @(posedge clk) begin
      if (ag_grant[pipe]) begin
        tlb_set_q[pipe]   <= ag_set[pipe];
        tlb_bank_q[pipe]  <= ag_bank[pipe];
        tlb_lanes_q[pipe] <= ag_lanes[pipe];
      end
    end

    assign tlb_live[pipe] = tlb_valid_q[pipe] && tlb_pipe_valid[pipe];
    assign tlb_hash[pipe] = waypred_hash(tlb_va[pipe]);

    // Predict only ways that hold a line. A tag written during the TLB stage makes the
    // registered copy stale, so that way cannot hit in DATA.
    always_comb begin
      for (int way = 0; way < L1_WAYS; way++) begin
        tlb_ways_valid[pipe][way] = line_valid(line_state[tlb_set_q[pipe]][way]);
        tlb_stale[pipe][way] = tag_write_grant && tag_write_set == tlb_set_q[pipe] &&
            tag_write_way == WAY_WIDTH'(way);
      end
    end

    assign tlb_wants_read[pipe] = tlb_live[pipe] && predict_valid[pipe] && !tlb_no_read[pipe];

    // A mispredict in DATA always takes out the same pipe's TLB-stage load. Its data read
    // has already launched, because the tag compare is too late for the macro enable.
    assign tlb_cancel[pipe] = tlb_valid_q[pipe] && (tlb_bank_cancel[pipe] || data_mispredict[pipe]);

    // DATA stage: register the tags read in AG
    always_ff @(posedge clk) begin
      if (rst) data_valid_q[pipe] <= 1'b0;
      else data_valid_q[pipe] <= tlb_live[pipe] && !tlb_cancel[pipe];
    end

    always_ff @(posedge clk) begin
      if (tlb_live[pipe]) begin
        data_set_q[pipe]       <= tlb_set_q[pipe];
        data_bank_q[pipe]      <= tlb_bank_q[pipe];
        data_lanes_q[pipe]     <= tlb_lanes_q[pipe];
        data_tag_q[pipe]       <= tag_rdata[tlb_set_q[pipe][SetBankWidth-1:0]][pipe];
        data_stale_q[pipe]     <= tlb_stale[pipe];
        data_read_q[pipe]      <= tlb_read[pipe];
        data_read_way_q[pipe]  <= predict_way[pipe];
        data_no_read_q[pipe]   <= tlb_no_read[pipe];
        data_hash_q[pipe]      <= tlb_hash[pipe];
        data_row_q[pipe]       <= tlb_row[pipe];
        data_row_known_q[pipe] <= tlb_row_known[pipe];
      end
    end

    // Compare tags
    assign data_live[pipe] = data_valid_q[pipe] && data_pipe_valid[pipe];

    always_comb begin
      for (int way = 0; way < L1_WAYS; way++) begin
        data_hit_ways[pipe][way] = line_valid(line_state[data_set_q[pipe]][way]) &&
            !data_stale_q[pipe][way] && data_tag_q[pipe][way] == data_ptag[pipe];
      end
      data_way[pipe] = '0;
      for (int way = L1_WAYS - 1; way >= 0; way--) begin
        if (data_hit_ways[pipe][way]) data_way[pipe] = WAY_WIDTH'(way);
      end
      data_hit[pipe] = data_live[pipe] && |data_hit_ways[pipe];
      data_state[pipe] = data_hit[pipe] ? state_at(line_state, data_set_q[pipe], data_way[pipe]) :
          LINE_INVALID;
      data_mispredict[pipe] = data_hit[pipe] && !data_no_read_q[pipe] &&
          !(data_read_q[pipe] && data_read_way_q[pipe] == data_way[pipe]);
    end
  end

  assign tlb_same_line = tlb_va[0][VA_WIDTH-1:LINE_OFFSET_WIDTH] ==
      tlb_va[1][VA_WIDTH-1:LINE_OFFSET_WIDTH];

  // Train the predictors on one mispredict, pipe 0 first, with the row it read
  // A load whose row was not wholly known, because its read was skipped or taken by a
  // buffered write, does not train, so that no stale way enters a full row.
  assign train_pipe = data_mispredict & data_row_known_q;

  always_comb begin
    pred_train_valid = waypred_enable && |train_pipe;
    pred_train_set   = train_pipe[0] ? data_set_q[0] : data_set_q[1];
    pred_train_way   = train_pipe[0] ? data_way[0] : data_way[1];
    pred_train_hash  = train_pipe[0] ? data_hash_q[0] : data_hash_q[1];
    pred_train_row   = train_pipe[0] ? data_row_q[0] : data_row_q[1];
  end

endmodule
