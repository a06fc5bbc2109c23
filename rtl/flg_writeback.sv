// Writeback entries

module flg_writeback
  import flg_pkg::*;
#(
    localparam int IdWidth = $clog2(WRITEBACK_ENTRIES)
) (
    input logic clk,
    input logic rst,

    // Allocation from a victim take
    output logic                       free_any,
    output logic [        IdWidth-1:0] free_id,
    input  logic                       alloc_valid,
    input  logic [LINE_ADDR_WIDTH-1:0] alloc_line,
    input  logic [      SET_WIDTH-1:0] alloc_set,
    input  logic [      WAY_WIDTH-1:0] alloc_way,

    // Line read
    output logic                  read_request,
    output logic [ SET_WIDTH-1:0] read_set,
    output logic [ WAY_WIDTH-1:0] read_way,
    output logic                  read_beat,
    output logic [   IdWidth-1:0] read_id,
    input  logic                  read_grant,
    input  logic                  read_resp_valid,
    input  logic [   IdWidth-1:0] read_resp_id,
    input  logic                  read_resp_beat,
    input  logic [BEAT_WIDTH-1:0] read_resp_data,

    // PutM beats
    output logic                    put_valid,
    input  logic                    put_ready,
    output logic [COH_ID_WIDTH-1:0] put_id,
    output logic [    PA_WIDTH-1:0] put_addr,
    output logic                    put_beat,
    output logic [  BEAT_WIDTH-1:0] put_data,

    // Put acknowledgement
    input logic               ack_valid,
    input logic [IdWidth-1:0] ack_id,

    // Status for Gets and snoops
    output logic [WRITEBACK_ENTRIES-1:0]                      entry_valid,
    output logic [WRITEBACK_ENTRIES-1:0]                      entry_read_done,
    output logic [WRITEBACK_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line,
    input  logic [          IdWidth-1:0]                      snoop_id,
    output logic [   BEATS_PER_LINE-1:0][     BEAT_WIDTH-1:0] snoop_data
);

  logic [WRITEBACK_ENTRIES-1:0][     SET_WIDTH-1:0]                 entry_set;
  logic [WRITEBACK_ENTRIES-1:0][     WAY_WIDTH-1:0]                 entry_way;
  logic [WRITEBACK_ENTRIES-1:0][BEATS_PER_LINE-1:0]                 beat_issued;
  logic [WRITEBACK_ENTRIES-1:0][BEATS_PER_LINE-1:0]                 beat_present;
  logic [WRITEBACK_ENTRIES-1:0]                                     put_done;
  logic [WRITEBACK_ENTRIES-1:0][BEATS_PER_LINE-1:0][BEAT_WIDTH-1:0] entry_data;

  logic [WRITEBACK_ENTRIES-1:0]                                     read_wanted;
  logic [WRITEBACK_ENTRIES-1:0]                                     put_wanted;
  logic                                                             read_pick_valid;
  logic [          IdWidth-1:0]                                     read_pick;
  logic                                                             put_pick_valid;
  logic [          IdWidth-1:0]                                     put_pick;
  logic                                                             put_active;
  logic [          IdWidth-1:0]                                     put_entry;
  logic [          IdWidth-1:0]                                     put_select;

  // Find a free entry
  always_comb begin
    free_any = 1'b0;
    free_id  = '0;
    for (int i = 0; i < WRITEBACK_ENTRIES; i++) begin
      if (!entry_valid[i] && !free_any) begin
        free_any = 1'b1;
        free_id  = IdWidth'(i);
      end
    end
  end

  // Gather read and put candidates
  always_comb begin
    for (int i = 0; i < WRITEBACK_ENTRIES; i++) begin
      read_wanted[i] = entry_valid[i] && !(&beat_issued[i]);
      entry_read_done[i] = &beat_present[i];
      put_wanted[i] = entry_valid[i] && entry_read_done[i] && !put_done[i];
    end
  end

  // Offer line reads from a register, so the read pick stays out of the bank arbiter. An
  // offer holds until it is taken, and the second beat follows the first directly.
  logic                         read_offer_valid;
  logic [          IdWidth-1:0] read_offer_id;
  logic [        SET_WIDTH-1:0] read_offer_set;
  logic [        WAY_WIDTH-1:0] read_offer_way;
  logic                         read_offer_beat;
  logic                         read_offer_load;
  logic                         read_offer_second;
  logic [WRITEBACK_ENTRIES-1:0] read_candidates;

  always_comb begin
    read_candidates = read_wanted;
    if (read_offer_valid) read_candidates[read_offer_id] = 1'b0;
    read_offer_load   = !read_offer_valid || read_grant;
    read_offer_second = read_grant && !read_offer_beat;
  end

  flg_mshr_arb #(
      .REQUESTERS(WRITEBACK_ENTRIES)
  ) u_read_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (read_candidates),
      .advance    (read_offer_load && !read_offer_second),
      .grant_valid(read_pick_valid),
      .grant_index(read_pick)
  );

  always_ff @(posedge clk) begin
    if (rst) read_offer_valid <= 1'b0;
    else if (read_offer_load) read_offer_valid <= read_offer_second || read_pick_valid;
  end

  always_ff @(posedge clk) begin
    if (read_offer_second) begin
      read_offer_beat <= 1'b1;
    end else if (read_offer_load && read_pick_valid) begin
      read_offer_id   <= read_pick;
      read_offer_set  <= entry_set[read_pick];
      read_offer_way  <= entry_way[read_pick];
      read_offer_beat <= beat_issued[read_pick][0];
    end
  end

  flg_mshr_arb #(
      .REQUESTERS(WRITEBACK_ENTRIES)
  ) u_put_arb (
      .clk        (clk),
      .rst        (rst),
      .request    (put_wanted),
      .advance    (put_valid && put_ready && put_beat),
      .grant_valid(put_pick_valid),
      .grant_index(put_pick)
  );

  // Present one line read
  always_comb begin
    read_request = read_offer_valid;
    read_id = read_offer_id;
    read_set = read_offer_set;
    read_way = read_offer_way;
    read_beat = read_offer_beat;
  end

  // Present PutM beats back to back
  always_comb begin
    put_select = put_active ? put_entry : put_pick;
    put_valid = put_active || put_pick_valid;
    put_id = COH_ID_WRITEBACK_BASE + COH_ID_WIDTH'(put_select);
    put_addr = {entry_line[put_select], {LINE_OFFSET_WIDTH{1'b0}}};
    put_beat = put_active;
    put_data = entry_data[put_select][put_active];
    snoop_data = entry_data[snoop_id];
  end

  // Allocate, free and open entries
  always_ff @(posedge clk) begin
    if (rst) begin
      entry_valid <= '0;
      put_active  <= 1'b0;
      put_entry   <= '0;
    end else begin
      if (alloc_valid) begin
        entry_valid[free_id] <= 1'b1;
      end
      if (ack_valid) begin
        entry_valid[ack_id] <= 1'b0;
      end
      if (put_valid && put_ready) begin
        put_active <= !put_beat;
        put_entry  <= put_select;
      end
    end
  end

  // Track reads and puts
  always_ff @(posedge clk) begin
    for (int i = 0; i < WRITEBACK_ENTRIES; i++) begin
      if (rst || (alloc_valid && (free_id == IdWidth'(i)))) begin
        beat_issued[i] <= '0;
        beat_present[i] <= '0;
        put_done[i] <= 1'b0;
      end else begin
        if (read_grant && (read_offer_id == IdWidth'(i))) begin
          beat_issued[i][read_beat] <= 1'b1;
        end
        if (read_resp_valid && (read_resp_id == IdWidth'(i))) begin
          beat_present[i][read_resp_beat] <= 1'b1;
        end
        if (put_valid && put_ready && put_beat && (put_select == IdWidth'(i))) begin
          put_done[i] <= 1'b1;
        end
      end
    end
  end

  // Capture fields and data
  logic [WRITEBACK_ENTRIES-1:0] field_enable;
  logic [WRITEBACK_ENTRIES-1:0] data_enable;

  always_comb begin
    for (int i = 0; i < WRITEBACK_ENTRIES; i++) begin
      field_enable[i] = alloc_valid && (free_id == IdWidth'(i));
      data_enable[i]  = read_resp_valid && (read_resp_id == IdWidth'(i));
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WRITEBACK_ENTRIES; i++) begin
      if (field_enable[i]) begin
        entry_line[i] <= alloc_line;
        entry_set[i]  <= alloc_set;
        entry_way[i]  <= alloc_way;
      end
      if (data_enable[i]) entry_data[i][read_resp_beat] <= read_resp_data;
    end
  end

endmodule
