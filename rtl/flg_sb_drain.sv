// Store buffer lane writes

module flg_sb_drain
  import flg_pkg::*;
#(
    parameter  int SB_ENTRIES   = 16,
    parameter  int DRAIN_BOUND  = 16,
    localparam int SbIndexWidth = $clog2(SB_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Entries
    input logic [SB_ENTRIES-1:0]                 eligible,
    input logic [SB_ENTRIES-1:0]                 owned,
    input logic [SB_ENTRIES-1:0]                 lost_hit,
    input logic [SB_ENTRIES-1:0][SB_ENTRIES-1:0] older,
    input logic [SB_ENTRIES-1:0][DATA_BANKS-1:0] pending_banks,
    input logic [SB_ENTRIES-1:0][ SET_WIDTH-1:0] entry_set,
    input logic [SB_ENTRIES-1:0][ WAY_WIDTH-1:0] entry_way,

    // Drain pick and its word
    output logic [    SB_ENTRIES-1:0] drain_pick,
    input  logic [    BANK_WIDTH-1:0] drain_bank,
    input  logic [BYTES_PER_WORD-1:0] drain_byte_mask,
    input  logic [    WORD_WIDTH-1:0] drain_data,

    // Store write and merge ports of the L1
    output logic                      dc_write_valid,
    output logic [     SET_WIDTH-1:0] dc_write_set,
    output logic [     WAY_WIDTH-1:0] dc_write_way,
    output logic [    BANK_WIDTH-1:0] dc_write_bank,
    output logic [LANES_PER_BANK-1:0] dc_write_lane_mask,
    output logic [    WORD_WIDTH-1:0] dc_write_data,
    output logic                      dc_write_urgent,
    input  logic                      dc_write_ready,
    output logic                      dc_merge_valid,
    output logic [     SET_WIDTH-1:0] dc_merge_set,
    output logic [     WAY_WIDTH-1:0] dc_merge_way,
    output logic [    BANK_WIDTH-1:0] dc_merge_bank,
    output logic                      dc_merge_urgent,
    input  logic                      dc_merge_ready,
    input  logic [    WORD_WIDTH-1:0] dc_merge_resp_data,
    output logic [     SET_WIDTH-1:0] dc_next_set,
    output logic [     WAY_WIDTH-1:0] dc_next_way,

    // Lane writes in flight
    output logic                    ahead_load,
    output logic                    ahead_valid,
    output logic [SbIndexWidth-1:0] ahead_index,
    output logic [  BANK_WIDTH-1:0] ahead_bank,
    output logic                    ahead_drop,
    output logic                    request_valid,
    output logic [SbIndexWidth-1:0] request_index,
    output logic [  BANK_WIDTH-1:0] request_bank,
    output logic                    request_drop,
    output logic                    merge_read_valid,
    output logic                    merge_write_valid,
    output logic [SbIndexWidth-1:0] merge_index
);

  localparam int DrainCountWidth = $clog2(DRAIN_BOUND + 1);
  localparam int LaneBytes = LANE_WIDTH / 8;

  function automatic logic [SbIndexWidth-1:0] encode(input logic [SB_ENTRIES-1:0] onehot);
    logic [SbIndexWidth-1:0] index;
    index = '0;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    if (onehot[entry]) index = index | SbIndexWidth'(entry);
    return index;
  endfunction

  // Pick the oldest of a set of entries
  function automatic logic [SB_ENTRIES-1:0] oldest_of(input logic [SB_ENTRIES-1:0] value);
    logic [SB_ENTRIES-1:0] pick;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      pick[entry] = value[entry];
      for (int other = 0; other < SB_ENTRIES; other++)
      if (value[other] && older[other][entry]) pick[entry] = 1'b0;
    end
    return pick;
  endfunction

  // Choose the next lane write
  logic                       drain_any;
  logic [   SbIndexWidth-1:0] drain_index;
  logic [ LANES_PER_BANK-1:0] drain_lanes;
  logic                       drain_whole;
  logic [DrainCountWidth-1:0] drain_wait;

  always_comb begin
    logic [SB_ENTRIES-1:0] want;
    for (int entry = 0; entry < SB_ENTRIES; entry++)
    want[entry] = eligible[entry] && owned[entry] && |pending_banks[entry] && !lost_hit[entry];
    drain_pick  = oldest_of(want);
    drain_any   = |want;
    drain_index = encode(drain_pick);
    drain_whole = 1'b1;
    for (int lane = 0; lane < LANES_PER_BANK; lane++) begin
      drain_lanes[lane] = |drain_byte_mask[LaneBytes*lane+:LaneBytes];
      if (drain_lanes[lane] && !(&drain_byte_mask[LaneBytes*lane+:LaneBytes])) drain_whole = 1'b0;
    end
  end

  // Hold the chosen lane write in an ahead register, then in a request register
  // The L1 sees only the request register, and records the place of the next request a cycle
  // early from the ahead register, so the drain pick never reaches the L1 in the same cycle.
  // The lane counts as issued from the pick on, and a loss of the line before the write goes
  // out drops the lane from either register and gives it back.
  logic [     SET_WIDTH-1:0] ahead_set;
  logic [     WAY_WIDTH-1:0] ahead_way;
  logic [LANES_PER_BANK-1:0] ahead_lanes;
  logic [BYTES_PER_WORD-1:0] ahead_byte_mask;
  logic [    WORD_WIDTH-1:0] ahead_data;
  logic                      ahead_whole;
  logic [     SET_WIDTH-1:0] request_set;
  logic [     WAY_WIDTH-1:0] request_way;
  logic [LANES_PER_BANK-1:0] request_lanes;
  logic [BYTES_PER_WORD-1:0] request_byte_mask;
  logic [    WORD_WIDTH-1:0] request_data;
  logic                      request_whole;
  logic                      request_fire;
  logic                      request_load;

  // Read for a merge and write two cycles later
  logic [    BANK_WIDTH-1:0] merge_bank;
  logic [     SET_WIDTH-1:0] merge_set;
  logic [     WAY_WIDTH-1:0] merge_way;
  logic [LANES_PER_BANK-1:0] merge_lanes;
  logic [BYTES_PER_WORD-1:0] merge_byte_mask;
  logic [    WORD_WIDTH-1:0] merge_data;
  logic [    WORD_WIDTH-1:0] merge_write_data;
  logic                      merge_fire;
  logic                      write_fire;
  logic                      merge_write_fire;

  always_comb begin
    dc_merge_valid = !rst && request_valid && !request_whole && !merge_read_valid &&
        !merge_write_valid;
    dc_merge_set = request_set;
    dc_merge_way = request_way;
    dc_merge_bank = request_bank;
    dc_merge_urgent = drain_wait == DrainCountWidth'(DRAIN_BOUND);
    merge_fire = dc_merge_valid && dc_merge_ready;

    if (merge_write_valid) begin
      dc_write_valid = !rst;
      dc_write_set = merge_set;
      dc_write_way = merge_way;
      dc_write_bank = merge_bank;
      dc_write_lane_mask = merge_lanes;
      dc_write_data = merge_write_data;
      dc_write_urgent = 1'b1;
    end else begin
      dc_write_valid = !rst && request_valid && request_whole;
      dc_write_set = request_set;
      dc_write_way = request_way;
      dc_write_bank = request_bank;
      dc_write_lane_mask = request_lanes;
      dc_write_data = request_data;
      dc_write_urgent = drain_wait == DrainCountWidth'(DRAIN_BOUND);
    end
    merge_write_fire = merge_write_valid && dc_write_ready;
    write_fire = !merge_write_valid && dc_write_valid && dc_write_ready;

    dc_next_set = ahead_set;
    dc_next_way = ahead_way;

    request_fire = write_fire || merge_fire;
    request_drop = request_valid && !request_fire &&
        (lost_hit[request_index] || !owned[request_index]);
    ahead_drop = ahead_valid && (lost_hit[ahead_index] || !owned[ahead_index]);
    request_load = ahead_valid && !ahead_drop && (!request_valid || request_fire || request_drop);
    ahead_load = drain_any && (!ahead_valid || request_load || ahead_drop);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      ahead_valid <= 1'b0;
    end else if (ahead_load) begin
      ahead_valid <= 1'b1;
    end else if (request_load || ahead_drop) begin
      ahead_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ahead_load) begin
      ahead_index     <= drain_index;
      ahead_bank      <= drain_bank;
      ahead_set       <= entry_set[drain_index];
      ahead_way       <= entry_way[drain_index];
      ahead_lanes     <= drain_lanes;
      ahead_byte_mask <= drain_byte_mask;
      ahead_data      <= drain_data;
      ahead_whole     <= drain_whole;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      request_valid <= 1'b0;
    end else if (request_load) begin
      request_valid <= 1'b1;
    end else if (request_fire || request_drop) begin
      request_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_load) begin
      request_index     <= ahead_index;
      request_bank      <= ahead_bank;
      request_set       <= ahead_set;
      request_way       <= ahead_way;
      request_lanes     <= ahead_lanes;
      request_byte_mask <= ahead_byte_mask;
      request_data      <= ahead_data;
      request_whole     <= ahead_whole;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      merge_read_valid  <= 1'b0;
      merge_write_valid <= 1'b0;
    end else begin
      merge_read_valid <= merge_fire;
      if (merge_read_valid) merge_write_valid <= 1'b1;
      else if (merge_write_fire) merge_write_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_fire) begin
      merge_index     <= request_index;
      merge_bank      <= request_bank;
      merge_set       <= request_set;
      merge_way       <= request_way;
      merge_lanes     <= request_lanes;
      merge_byte_mask <= request_byte_mask;
      merge_data      <= request_data;
    end

    // Merge the answer into the write word as it arrives. The L1 answers in the cycle after the
    // read, so the write port never sees the L1's read data in the same cycle.
    if (merge_read_valid)
      for (int b = 0; b < BYTES_PER_WORD; b++)
      merge_write_data[8*b+:8] <= merge_byte_mask[b] ? merge_data[8*b+:8] :
          dc_merge_resp_data[8*b+:8];
  end

  // Count the cycles a lane write has waited
  always_ff @(posedge clk) begin
    if (rst) drain_wait <= '0;
    else if (!request_valid || request_fire) drain_wait <= '0;
    else if (drain_wait != DrainCountWidth'(DRAIN_BOUND)) drain_wait <= drain_wait + 1'b1;
  end

endmodule
