// Writeback entry stay bound proof

module flg_writeback_formal
  import flg_pkg::*;
#(
    parameter  int READ_WAIT   = 2,
    parameter  int PUT_WAIT    = 6,
    parameter  int ANSWER_WAIT = 8,
    localparam int IdWidth     = $clog2(WRITEBACK_ENTRIES)
) (
    input logic clk,
    input logic rst,

    input logic                       alloc_valid,
    input logic [LINE_ADDR_WIDTH-1:0] alloc_line,
    input logic [      SET_WIDTH-1:0] alloc_set,
    input logic [      WAY_WIDTH-1:0] alloc_way,

    input logic                  read_grant,
    input logic [BEAT_WIDTH-1:0] read_resp_data,

    input logic put_ready,

    input logic               ack_valid,
    input logic [IdWidth-1:0] ack_id,

    input logic [IdWidth-1:0] snoop_id,

    input logic [IdWidth-1:0] tracked
);

  logic                                              free_any;
  logic [          IdWidth-1:0]                      free_id;
  logic                                              read_request;
  logic [        SET_WIDTH-1:0]                      read_set;
  logic [        WAY_WIDTH-1:0]                      read_way;
  logic                                              read_beat;
  logic [          IdWidth-1:0]                      read_id;
  logic                                              put_valid;
  logic [     COH_ID_WIDTH-1:0]                      put_id;
  logic [         PA_WIDTH-1:0]                      put_addr;
  logic                                              put_beat;
  logic [       BEAT_WIDTH-1:0]                      put_data;
  logic [WRITEBACK_ENTRIES-1:0]                      entry_valid;
  logic [WRITEBACK_ENTRIES-1:0]                      entry_read_done;
  logic [WRITEBACK_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] entry_line;
  logic [   BEATS_PER_LINE-1:0][     BEAT_WIDTH-1:0] snoop_data;

  logic                                              read_resp_valid;
  logic [          IdWidth-1:0]                      read_resp_id;
  logic                                              read_resp_beat;

  flg_writeback u_writeback (
      .clk            (clk),
      .rst            (rst),
      .free_any       (free_any),
      .free_id        (free_id),
      .alloc_valid    (alloc_valid),
      .alloc_line     (alloc_line),
      .alloc_set      (alloc_set),
      .alloc_way      (alloc_way),
      .read_request   (read_request),
      .read_set       (read_set),
      .read_way       (read_way),
      .read_beat      (read_beat),
      .read_id        (read_id),
      .read_grant     (read_grant),
      .read_resp_valid(read_resp_valid),
      .read_resp_id   (read_resp_id),
      .read_resp_beat (read_resp_beat),
      .read_resp_data (read_resp_data),
      .put_valid      (put_valid),
      .put_ready      (put_ready),
      .put_id         (put_id),
      .put_addr       (put_addr),
      .put_beat       (put_beat),
      .put_data       (put_data),
      .ack_valid      (ack_valid),
      .ack_id         (ack_id),
      .entry_valid    (entry_valid),
      .entry_read_done(entry_read_done),
      .entry_line     (entry_line),
      .snoop_id       (snoop_id),
      .snoop_data     (snoop_data)
  );

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Allocate only when an entry is free, as the victim take does
  always_comb begin
    if (!rst) assume (!alloc_valid || free_any);
  end

  // Grant a line read within READ_WAIT cycles and answer it in the next cycle
  logic [3:0] read_wait;

  always_ff @(posedge clk) begin
    if (rst || !read_request || read_grant) read_wait <= '0;
    else if (read_wait != 4'hf) read_wait <= read_wait + 1'b1;
    if (rst) read_resp_valid <= 1'b0;
    else read_resp_valid <= read_grant;
    read_resp_id   <= read_id;
    read_resp_beat <= read_beat;
  end

  always_comb begin
    if (!rst) begin
      assume (!read_grant || read_request);
      assume (read_wait < 4'(READ_WAIT));
    end
  end

  // Take a PutM beat within PUT_WAIT cycles, the bound of the coherence arbiter
  logic [3:0] put_wait;

  always_ff @(posedge clk) begin
    if (rst || !put_valid || put_ready) put_wait <= '0;
    else if (put_wait != 4'hf) put_wait <= put_wait + 1'b1;
  end

  always_comb begin
    if (!rst) assume (put_wait < 4'(PUT_WAIT));
  end

  // Acknowledge a sent PutM once, and the tracked entry's within ANSWER_WAIT cycles of its
  // second beat. The other entries' acknowledgements may wait, because an entry that waits
  // for one asks for no port.
  logic [WRITEBACK_ENTRIES-1:0] put_sent;
  logic [                  3:0] answer_wait;
  logic [          IdWidth-1:0] tracked_q;
  logic                         second_taken;

  assign second_taken = put_valid && put_ready && put_beat;

  always_ff @(posedge clk) begin
    tracked_q <= tracked;
    for (int i = 0; i < WRITEBACK_ENTRIES; i++) begin
      if (rst || (ack_valid && ack_id == IdWidth'(i))) put_sent[i] <= 1'b0;
      else if (second_taken && put_id == COH_ID_WRITEBACK_BASE + COH_ID_WIDTH'(i))
        put_sent[i] <= 1'b1;
    end
    if (rst || !put_sent[tracked]) answer_wait <= '0;
    else if (answer_wait != 4'hf) answer_wait <= answer_wait + 1'b1;
  end

  always_comb begin
    if (started) assume (tracked == tracked_q);
    if (!rst) begin
      assume (!ack_valid || put_sent[ack_id]);
      assume (answer_wait < 4'(ANSWER_WAIT));
    end
  end

  // Offer the second PutM beat from the cycle after the first is taken until it is taken
  logic put_second;

  always_ff @(posedge clk) begin
    if (rst) put_second <= 1'b0;
    else if (put_valid && put_ready) put_second <= !put_beat;
  end

  always_comb begin
    if (!rst) begin
      if (put_second)
        a_put_second :
        assert (put_valid && put_beat);
        else if (put_valid) a_put_first : assert (!put_beat);
    end
  end

  // Count the cycles of a read offer and of a PutM, and the reads and PutMs of other entries
  // that go ahead of the tracked entry
  logic [3:0] offer_cycles;
  logic [3:0] put_cycles;
  logic [3:0] reads_ahead;
  logic [3:0] puts_ahead;
  logic       tracked_read;
  logic       tracked_put;
  logic       other_offer;
  logic       other_put;

  assign tracked_read = entry_valid[tracked] && !(&u_writeback.beat_issued[tracked]) &&
      !(u_writeback.read_offer_valid && u_writeback.read_offer_id == tracked);
  assign tracked_put = u_writeback.put_wanted[tracked];
  assign other_offer = u_writeback.read_offer_load && !u_writeback.read_offer_second &&
      u_writeback.read_pick_valid && u_writeback.read_pick != tracked;
  assign other_put = second_taken && u_writeback.put_select != tracked;

  always_ff @(posedge clk) begin
    if (rst || !u_writeback.read_offer_valid || u_writeback.read_offer_load) offer_cycles <= '0;
    else if (offer_cycles != 4'hf) offer_cycles <= offer_cycles + 1'b1;
    if (rst || !put_valid || second_taken) put_cycles <= '0;
    else if (put_cycles != 4'hf) put_cycles <= put_cycles + 1'b1;
    if (rst || !tracked_read) reads_ahead <= '0;
    else if (other_offer && reads_ahead != 4'hf) reads_ahead <= reads_ahead + 1'b1;
    if (rst || !tracked_put) puts_ahead <= '0;
    else if (other_put && puts_ahead != 4'hf) puts_ahead <= puts_ahead + 1'b1;
  end

  // Bound each read offer and PutM, and let at most WRITEBACK_ENTRIES - 1 others go first
  always_comb begin
    if (!rst) begin
      a_offer_cycles : assert (offer_cycles < 4'(2 * READ_WAIT));
      a_put_cycles : assert (put_cycles < 4'(2 * PUT_WAIT));
      a_reads_ahead : assert (reads_ahead < 4'(WRITEBACK_ENTRIES));
      a_puts_ahead : assert (puts_ahead < 4'(WRITEBACK_ENTRIES));
    end
  end

endmodule
