// L1 bank arbiter fill bound proof

module flg_bank_arb_formal
  import flg_pkg::*;
#(
    parameter  int L1_WAYS       = 4,
    parameter  int URGENT_CYCLES = 8,
    parameter  int FILL_BOUND    = 13,
    parameter  int URGENT_LOSSES = 4,
    localparam int MacrosPerLane = L1_WAYS / 2,
    localparam int RowWidth      = SET_WIDTH + 1
) (
    input logic clk,
    input logic rst,

    input logic [LOAD_PIPES-1:0]                 ag_valid,
    input logic [LOAD_PIPES-1:0][ SET_WIDTH-1:0] ag_set,
    input logic [LOAD_PIPES-1:0][BANK_WIDTH-1:0] ag_bank,
    input logic [LOAD_PIPES-1:0]                 ag_tag_grant,

    input logic [LOAD_PIPES-1:0]                     tlb_drop,
    input logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] tlb_lanes,
    input logic [LOAD_PIPES-1:0]                     tlb_wants_read,
    input logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] tlb_way,
    input logic                                      tlb_same_line,

    input logic [LOAD_PIPES-1:0]                     mispredict,
    input logic [LOAD_PIPES-1:0][     WAY_WIDTH-1:0] reread_way,
    input logic [LOAD_PIPES-1:0][LANES_PER_BANK-1:0] reread_lanes,

    input logic                  fill_valid,
    input logic [ SET_WIDTH-1:0] fill_set,
    input logic [ WAY_WIDTH-1:0] fill_way,
    input logic                  fill_beat,
    input logic [BEAT_WIDTH-1:0] fill_data,

    input logic                 read_valid,
    input logic                 read_urgent,
    input logic [SET_WIDTH-1:0] read_set,
    input logic [WAY_WIDTH-1:0] read_way,
    input logic                 read_beat,

    input logic                      write_valid,
    input logic [     SET_WIDTH-1:0] write_set,
    input logic [     WAY_WIDTH-1:0] write_way,
    input logic [    BANK_WIDTH-1:0] write_bank,
    input logic [LANES_PER_BANK-1:0] write_lanes,
    input logic [    WORD_WIDTH-1:0] write_data,
    input logic                      write_urgent,

    input logic                  merge_valid,
    input logic                  merge_allowed,
    input logic                  merge_held,
    input logic [ SET_WIDTH-1:0] merge_set,
    input logic [ WAY_WIDTH-1:0] merge_way,
    input logic [BANK_WIDTH-1:0] merge_bank,
    input logic                  merge_urgent
);

  logic [LOAD_PIPES-1:0]                 ag_grant;
  logic [LOAD_PIPES-1:0]                 tlb_cancel;
  logic [LOAD_PIPES-1:0]                 tlb_read;
  logic                                  fill_ready;
  logic                                  read_ready;
  logic                                  write_ready;
  logic                                  merge_ready;
  logic                                  fill_urgent;

  // Follow the load pipe stages and the merge reservation as the L1 registers them
  logic [LOAD_PIPES-1:0]                 tlb_live;
  logic [LOAD_PIPES-1:0]                 tlb_valid_q;
  logic [LOAD_PIPES-1:0][ SET_WIDTH-1:0] tlb_set_q;
  logic [LOAD_PIPES-1:0][BANK_WIDTH-1:0] tlb_bank_q;
  logic [LOAD_PIPES-1:0]                 data_valid_q;
  logic [LOAD_PIPES-1:0][ SET_WIDTH-1:0] data_set_q;
  logic [LOAD_PIPES-1:0][BANK_WIDTH-1:0] data_bank_q;
  logic [LOAD_PIPES-1:0]                 reread_valid_q;
  logic [LOAD_PIPES-1:0][ SET_WIDTH-1:0] reread_set_q;
  logic [LOAD_PIPES-1:0][BANK_WIDTH-1:0] reread_bank_q;
  logic                                  reserve_next_valid_q;
  logic                                  reserve_now_valid_q;
  logic [BANK_WIDTH-1:0]                 reserve_next_bank_q;
  logic [BANK_WIDTH-1:0]                 reserve_now_bank_q;
  logic                                  merge_take;

  assign tlb_live   = tlb_valid_q & ~tlb_drop;
  assign merge_take = merge_valid && merge_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      tlb_valid_q          <= '0;
      data_valid_q         <= '0;
      reread_valid_q       <= '0;
      reserve_next_valid_q <= 1'b0;
      reserve_now_valid_q  <= 1'b0;
    end else begin
      tlb_valid_q          <= ag_grant;
      data_valid_q         <= tlb_live & ~tlb_cancel;
      reread_valid_q       <= data_valid_q & mispredict;
      reserve_next_valid_q <= merge_take;
      reserve_now_valid_q  <= reserve_next_valid_q;
    end
    tlb_set_q           <= ag_set;
    tlb_bank_q          <= ag_bank;
    data_set_q          <= tlb_set_q;
    data_bank_q         <= tlb_bank_q;
    reread_set_q        <= data_set_q;
    reread_bank_q       <= data_bank_q;
    reserve_next_bank_q <= merge_bank;
    reserve_now_bank_q  <= reserve_next_bank_q;
  end

  // Raise the fill port's urgency after URGENT_CYCLES lost cycles since it last stood empty, and
  // hold it until the port empties, as the MSHR port arbiter does
  logic [4:0] fill_lost;
  logic [4:0] fill_wait;
  logic [4:0] urgent_lost;

  always_ff @(posedge clk) begin
    if (rst || !fill_valid) fill_lost <= '0;
    else if (!fill_ready && !fill_urgent) fill_lost <= fill_lost + 1'b1;
    if (rst || !fill_valid || fill_ready) fill_wait <= '0;
    else if (fill_wait != 5'h1f) fill_wait <= fill_wait + 1'b1;
    if (rst || !fill_valid) urgent_lost <= '0;
    else if (fill_urgent && !fill_ready && urgent_lost != 5'h1f) urgent_lost <= urgent_lost + 1'b1;
  end

  assign fill_urgent = fill_lost == 5'(URGENT_CYCLES);

  flg_bank_arb #(
      .L1_WAYS(L1_WAYS)
  ) u_bank_arb (
      .clk               (clk),
      .rst               (rst),
      .ag_valid          (ag_valid),
      .ag_set            (ag_set),
      .ag_bank           (ag_bank),
      .ag_tag_grant      (ag_tag_grant),
      .ag_grant          (ag_grant),
      .tlb_live          (tlb_live),
      .tlb_set           (tlb_set_q),
      .tlb_bank          (tlb_bank_q),
      .tlb_lanes         (tlb_lanes),
      .tlb_wants_read    (tlb_wants_read),
      .tlb_way           (tlb_way),
      .tlb_same_line     (tlb_same_line),
      .tlb_cancel        (tlb_cancel),
      .tlb_read          (tlb_read),
      .reread_valid      (reread_valid_q),
      .reread_set        (reread_set_q),
      .reread_bank       (reread_bank_q),
      .reread_way        (reread_way),
      .reread_lanes      (reread_lanes),
      .reserve_now_valid (reserve_now_valid_q),
      .reserve_now_bank  (reserve_now_bank_q),
      .reserve_next_valid(reserve_next_valid_q),
      .reserve_next_bank (reserve_next_bank_q),
      .fill_valid        (fill_valid),
      .fill_set          (fill_set),
      .fill_way          (fill_way),
      .fill_beat         (fill_beat),
      .fill_data         (fill_data),
      .fill_urgent       (fill_urgent),
      .fill_ready        (fill_ready),
      .read_valid        (read_valid),
      .read_snoop        (1'b0),
      .read_urgent       (read_urgent),
      .read_set          (read_set),
      .read_way          (read_way),
      .read_beat         (read_beat),
      .read_ready        (read_ready),
      .write_valid       (write_valid),
      .write_set         (write_set),
      .write_way         (write_way),
      .write_bank        (write_bank),
      .write_lanes       (write_lanes),
      .write_data        (write_data),
      .write_urgent      (write_urgent),
      .write_ready       (write_ready),
      .merge_valid       (merge_valid),
      .merge_allowed     (merge_allowed),
      .merge_held        (merge_held),
      .merge_set         (merge_set),
      .merge_way         (merge_way),
      .merge_bank        (merge_bank),
      .merge_urgent      (merge_urgent),
      .merge_ready       (merge_ready),
      .data_ce           (),
      .data_addr         (),
      .data_we           (),
      .data_wdata        (),
      .bank_user         ()
  );

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Hold a fill beat until it is taken, and let the store buffer offer no merge read while
  // one is in flight, as its merge registers do
  logic       fill_valid_q;
  logic       fill_ready_q;
  logic       fill_beat_q;
  logic [1:0] merge_gap;

  always_ff @(posedge clk) begin
    fill_valid_q <= fill_valid;
    fill_ready_q <= fill_ready;
    fill_beat_q  <= fill_beat;
    if (rst) merge_gap <= '0;
    else if (merge_take) merge_gap <= 2'd2;
    else if (merge_gap != '0) merge_gap <= merge_gap - 1'b1;
  end

  always_comb begin
    if (started && !rst) begin
      if (fill_valid_q && !fill_ready_q) assume (fill_valid && fill_beat == fill_beat_q);
      if (merge_gap != '0) assume (!merge_valid);
    end
  end

  // Take a fill beat within FILL_BOUND cycles, and lose at most URGENT_LOSSES cycles while the
  // port is urgent, however many beats follow
  always_comb begin
    if (!rst) begin
      a_fill_wait : assert (fill_wait < 5'(FILL_BOUND));
      a_urgent_losses : assert (urgent_lost <= 5'(URGENT_LOSSES));
    end
  end

endmodule
