// MSHR wakeups, grants and events

module flg_mshr_notify
  import flg_pkg::*;
#(
    parameter  int MSHR_COUNT     = 16,
    localparam int EntryIdWidth   = $clog2(MSHR_COUNT),
    localparam int MshrCountWidth = $clog2(MAX_MSHRS + 1)
) (
    input logic clk,
    input logic rst,

    // Entry fields
    input logic [MSHR_COUNT-1:0]                      entry_busy,
    input logic [MSHR_COUNT-1:0]                      entry_store,
    input logic [MSHR_COUNT-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input logic [MSHR_COUNT-1:0][      SET_WIDTH-1:0] entry_target_set,
    input logic [MSHR_COUNT-1:0][      WAY_WIDTH-1:0] entry_target_way,

    // Entry wakeups and announcements
    input  logic [MSHR_COUNT-1:0] wake_request,
    input  logic [MSHR_COUNT-1:0] wake_error,
    input  logic [MSHR_COUNT-1:0] wake_alias,
    output logic [MSHR_COUNT-1:0] wake_grant,
    input  logic [MSHR_COUNT-1:0] announce_request,
    output logic [MSHR_COUNT-1:0] announce_grant,

    // Lines lost, for the load queue
    input logic                       load_lost_valid,
    input logic                       load_lost_snoop,
    input logic [LINE_ADDR_WIDTH-1:0] load_lost_line,

    // Load queue wakeups
    flg_lq_wake_if.mshr wake,

    // Store-buffer grants
    output logic                       store_grant_valid,
    output logic [LINE_ADDR_WIDTH-1:0] store_grant_line,
    output logic [      SET_WIDTH-1:0] store_grant_set,
    output logic [      WAY_WIDTH-1:0] store_grant_way,
    output logic                       store_grant_error,

    // Events
    input  logic                      snoop_accepted,
    output logic [MshrCountWidth-1:0] evt_mshr_busy,
    output logic                      evt_snoop
);

  logic                    wake_pick_valid;
  logic [EntryIdWidth-1:0] wake_pick;
  logic                    announce_pick_valid;
  logic [EntryIdWidth-1:0] announce_pick;

  // Pick one wakeup and one announcement

  flg_mshr_arb #(
      .REQUESTERS(MSHR_COUNT)
  ) u_wake_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (wake_request),
      .advance    (wake_pick_valid),
      .grant_valid(wake_pick_valid),
      .grant_index(wake_pick)
  );

  flg_mshr_arb #(
      .REQUESTERS(MSHR_COUNT)
  ) u_announce_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (announce_request),
      .advance    (announce_pick_valid),
      .grant_valid(announce_pick_valid),
      .grant_index(announce_pick)
  );

  // Send wakeups, store-buffer grants and announcements
  always_comb begin
    wake.fill_valid = !rst && wake_pick_valid;
    wake.fill_mshr_id = MSHR_ID_WIDTH'(wake_pick);
    wake.fill_error = wake_error[wake_pick];
    wake.fill_alias = wake_alias[wake_pick];
    wake.alloc_valid = !rst && announce_pick_valid;
    wake.alloc_mshr_id = MSHR_ID_WIDTH'(announce_pick);
    wake.alloc_line = entry_line[announce_pick];
    wake.lost_valid = load_lost_valid;
    wake.lost_snoop = load_lost_snoop;
    wake.lost_line = load_lost_line;
    for (int m = 0; m < MSHR_COUNT; m++) begin
      wake_grant[m] = wake.fill_valid && (wake_pick == EntryIdWidth'(m));
      announce_grant[m] = wake.alloc_valid && (announce_pick == EntryIdWidth'(m));
    end

    store_grant_valid = wake.fill_valid && entry_store[wake_pick];
    store_grant_line  = entry_line[wake_pick];
    store_grant_set   = entry_target_set[wake_pick];
    store_grant_way   = entry_target_way[wake_pick];
    store_grant_error = wake_error[wake_pick];
  end

  // Count busy entries and accepted snoops
  always_ff @(posedge clk) begin
    if (rst) begin
      evt_mshr_busy <= '0;
      evt_snoop     <= 1'b0;
    end else begin
      evt_mshr_busy <= MshrCountWidth'($countones(entry_busy));
      evt_snoop     <= snoop_accepted;
    end
  end

endmodule
