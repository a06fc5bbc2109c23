// MSHR entry completion proof

module flg_mshr_entry_formal
  import flg_pkg::*;
#(
    parameter int GRANT_WAIT = 2,
    parameter int L2_WAIT = 4,
    parameter int WRITEBACK_WAIT = 4,
    parameter int TOUCH_MAX = 1,
    parameter int STEP_CHANGES = 13,
    parameter int STEP_BOUND = 64,
    parameter int OWN_BOUND = 64,
    localparam int WritebackIdWidth = $clog2(WRITEBACK_ENTRIES),
    localparam int WaitWidth = $clog2(L2_WAIT > GRANT_WAIT ? L2_WAIT + 1 : GRANT_WAIT + 1) + 1
) (
    input logic clk,
    input logic rst,

    input logic                         alloc_valid,
    input logic [  LINE_ADDR_WIDTH-1:0] alloc_line,
    input logic [        SET_WIDTH-1:0] alloc_set,
    input logic [PARTIAL_TAG_WIDTH-1:0] alloc_va_hash,
    input logic                         alloc_store,
    input logic                         alloc_oldest,
    input logic                         alloc_handover,

    input logic                       touch_valid,
    input logic [LINE_ADDR_WIDTH-1:0] touch_line,

    input logic                 probe_grant,
    input logic                 probe_resp_valid,
    input logic                 probe_resp_hit,
    input logic [SET_WIDTH-1:0] probe_resp_set,
    input logic [WAY_WIDTH-1:0] probe_resp_way,
    input logic [          2:0] probe_resp_state,

    input logic                        victim_taken,
    input logic [       WAY_WIDTH-1:0] victim_way,
    input logic                        victim_dirty,
    input logic [WritebackIdWidth-1:0] victim_writeback_id,

    input logic [WRITEBACK_ENTRIES-1:0]                      writeback_valid,
    input logic [WRITEBACK_ENTRIES-1:0]                      writeback_read_done,
    input logic [WRITEBACK_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] writeback_line,

    input logic state_grant,
    input logic fill_grant,
    input logic get_grant,

    input logic                         resp_valid,
    input logic [RESP_OPCODE_WIDTH-1:0] resp_opcode,
    input logic                         resp_beat,
    input logic                         resp_error,

    input logic wake_grant,
    input logic announce_grant,
    input logic done_grant,

    input logic                       oldest_waits,
    input logic                       used_valid,
    input logic [LINE_ADDR_WIDTH-1:0] used_line,
    input logic                       ack_grant,
    input logic                       ack_sent
);

  logic                         busy;
  logic [  LINE_ADDR_WIDTH-1:0] line;
  logic [        SET_WIDTH-1:0] target_set;
  logic [        WAY_WIDTH-1:0] target_way;
  logic [PARTIAL_TAG_WIDTH-1:0] va_hash;
  logic                         woken;
  logic                         store;
  logic                         probe_request;
  logic                         victim_request;
  logic                         victim_choose;
  logic [        SET_WIDTH-1:0] victim_set;
  logic                         state_request;
  logic [                  2:0] state_value;
  logic                         state_write_tag;
  logic                         state_write_state;
  logic                         state_lock_set;
  logic                         state_lock_clear;
  logic                         fill_request;
  logic                         fill_beat;
  logic                         get_request;
  logic [ REQ_OPCODE_WIDTH-1:0] get_opcode;
  logic                         wake_request;
  logic                         wake_error;
  logic                         wake_alias;
  logic                         announce_request;
  logic                         done_request;
  logic                         done_present;
  logic                         ack_pending;
  logic                         ack_request;

  flg_mshr_entry u_entry (
      .clk                (clk),
      .rst                (rst),
      .alloc_valid        (alloc_valid),
      .alloc_line         (alloc_line),
      .alloc_set          (alloc_set),
      .alloc_va_hash      (alloc_va_hash),
      .alloc_store        (alloc_store),
      .alloc_oldest       (alloc_oldest),
      .alloc_handover     (alloc_handover),
      .busy               (busy),
      .line               (line),
      .target_set         (target_set),
      .target_way         (target_way),
      .va_hash            (va_hash),
      .woken              (woken),
      .store              (store),
      .touch_valid        (touch_valid),
      .touch_line         (touch_line),
      .probe_request      (probe_request),
      .probe_grant        (probe_grant),
      .probe_resp_valid   (probe_resp_valid),
      .probe_resp_hit     (probe_resp_hit),
      .probe_resp_set     (probe_resp_set),
      .probe_resp_way     (probe_resp_way),
      .probe_resp_state   (probe_resp_state),
      .victim_request     (victim_request),
      .victim_choose      (victim_choose),
      .victim_set         (victim_set),
      .victim_taken       (victim_taken),
      .victim_way         (victim_way),
      .victim_dirty       (victim_dirty),
      .victim_writeback_id(victim_writeback_id),
      .writeback_valid    (writeback_valid),
      .writeback_read_done(writeback_read_done),
      .writeback_line     (writeback_line),
      .state_request      (state_request),
      .state_value        (state_value),
      .state_write_tag    (state_write_tag),
      .state_write_state  (state_write_state),
      .state_lock_set     (state_lock_set),
      .state_lock_clear   (state_lock_clear),
      .state_grant        (state_grant),
      .fill_request       (fill_request),
      .fill_beat          (fill_beat),
      .fill_grant         (fill_grant),
      .get_request        (get_request),
      .get_opcode         (get_opcode),
      .get_grant          (get_grant),
      .resp_valid         (resp_valid),
      .resp_opcode        (resp_opcode),
      .resp_beat          (resp_beat),
      .resp_error         (resp_error),
      .wake_request       (wake_request),
      .wake_error         (wake_error),
      .wake_alias         (wake_alias),
      .wake_grant         (wake_grant),
      .announce_request   (announce_request),
      .announce_grant     (announce_grant),
      .done_request       (done_request),
      .done_present       (done_present),
      .done_grant         (done_grant),
      .oldest_waits       (oldest_waits),
      .used_valid         (used_valid),
      .used_line          (used_line),
      .ack_pending        (ack_pending),
      .ack_request        (ack_request),
      .ack_grant          (ack_grant),
      .ack_sent           (ack_sent)
  );

  // Start in reset
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Allocate only an idle entry
  always_comb begin
    if (!rst) assume (!alloc_valid || !busy);
  end

  // Grant each shared port only to a request, within GRANT_WAIT cycles
  localparam int Ports = 9;
  logic [Ports-1:0] port_request;
  logic [Ports-1:0] port_grant;
  logic [Ports-1:0][WaitWidth-1:0] port_wait;

  assign port_request = {
    probe_request,
    victim_choose,
    state_request,
    fill_request,
    get_request,
    wake_request,
    announce_request,
    done_request,
    ack_request
  };
  assign port_grant = {
    probe_grant,
    victim_taken,
    state_grant,
    fill_grant,
    get_grant,
    wake_grant,
    announce_grant,
    done_grant,
    ack_grant
  };

  always_ff @(posedge clk) begin
    for (int port = 0; port < Ports; port++) begin
      if (rst || !port_request[port] || port_grant[port]) port_wait[port] <= '0;
      else if (port_wait[port] != '1) port_wait[port] <= port_wait[port] + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      for (int port = 0; port < Ports; port++) begin
        assume (!port_grant[port] || port_request[port]);
        assume (port_wait[port] < WaitWidth'(GRANT_WAIT));
      end
    end
  end

  // Answer a granted tag probe within GRANT_WAIT cycles
  logic                 probe_out;
  logic [WaitWidth-1:0] probe_wait;

  always_ff @(posedge clk) begin
    if (rst || probe_resp_valid) begin
      probe_out  <= 1'b0;
      probe_wait <= '0;
    end else if (probe_grant) begin
      probe_out  <= 1'b1;
      probe_wait <= '0;
    end else if (probe_out && probe_wait != '1) begin
      probe_wait <= probe_wait + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      assume (!probe_resp_valid || probe_out);
      assume (!probe_out || probe_wait < WaitWidth'(GRANT_WAIT));
    end
  end

  // Model the L2: two data beats or one upgrade grant per Get, each within L2_WAIT cycles
  logic                         l2_busy;
  logic                         l2_second;
  logic [RESP_OPCODE_WIDTH-1:0] l2_opcode;
  logic [                  4:0] l2_wait;
  logic                         l2_data;

  assign l2_data = resp_opcode == RESP_DATA_S || resp_opcode == RESP_DATA_E ||
      resp_opcode == RESP_DATA_M;

  always_ff @(posedge clk) begin
    if (rst) begin
      l2_busy   <= 1'b0;
      l2_second <= 1'b0;
      l2_wait   <= '0;
    end else if (get_request && get_grant) begin
      l2_busy   <= 1'b1;
      l2_second <= 1'b0;
      l2_wait   <= '0;
    end else if (resp_valid) begin
      l2_busy   <= l2_data && !resp_beat;
      l2_second <= 1'b1;
      l2_opcode <= resp_opcode;
      l2_wait   <= '0;
    end else if (l2_busy && l2_wait != '1) begin
      l2_wait <= l2_wait + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      assume (!resp_valid || l2_busy);
      assume (!l2_busy || l2_wait < WaitWidth'(L2_WAIT));
      if (resp_valid && !l2_second) assume (!resp_beat && (l2_data || resp_opcode == RESP_UPGRADE));
      if (resp_valid && l2_second) assume (resp_beat && resp_opcode == l2_opcode);
    end
  end

  // Send a granted acknowledgement within GRANT_WAIT cycles
  logic                 ack_out;
  logic [WaitWidth-1:0] ack_wait;

  always_ff @(posedge clk) begin
    if (rst || ack_sent) begin
      ack_out  <= 1'b0;
      ack_wait <= '0;
    end else if (ack_grant) begin
      ack_out  <= 1'b1;
      ack_wait <= '0;
    end else if (ack_out && ack_wait != '1) begin
      ack_wait <= ack_wait + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      assume (!ack_sent || ack_out);
      assume (!ack_out || ack_wait < WaitWidth'(GRANT_WAIT));
    end
  end

  // Let a writeback entry hold the line, or its victim read, for at most WRITEBACK_WAIT cycles
  // of an allocation
  logic                        put_pending;
  logic                        victim_wait;
  logic [WritebackIdWidth-1:0] victim_id;
  logic [                 7:0] put_wait;
  logic [                 7:0] read_wait;

  always_comb begin
    put_pending = 1'b0;
    for (int i = 0; i < WRITEBACK_ENTRIES; i++)
    if (writeback_valid[i] && writeback_line[i] == line) put_pending = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst || (alloc_valid && !busy)) put_wait <= '0;
    else if (busy && put_pending && put_wait != '1) put_wait <= put_wait + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      victim_wait <= 1'b0;
      read_wait   <= '0;
    end else if (victim_taken && victim_dirty) begin
      victim_wait <= 1'b1;
      victim_id   <= victim_writeback_id;
      read_wait   <= '0;
    end else if (victim_wait && (writeback_read_done[victim_id] || !writeback_valid[victim_id])) begin
      victim_wait <= 1'b0;
    end else if (victim_wait && read_wait != '1) begin
      read_wait <= read_wait + 1'b1;
    end
  end

  always_comb begin
    if (!rst) begin
      if (busy && put_pending) assume (put_wait < 8'(WRITEBACK_WAIT));
      assume (read_wait < 8'(WRITEBACK_WAIT));
    end
  end

  // Let the line change state under the entry at most TOUCH_MAX times an allocation
  logic [3:0] touch_count;

  always_ff @(posedge clk) begin
    if (rst || (alloc_valid && !busy)) touch_count <= '0;
    else if (busy && touch_valid && touch_line == line && touch_count != 4'hf)
      touch_count <= touch_count + 1'b1;
  end

  always_comb begin
    if (!rst && busy && touch_valid && touch_line == line) assume (touch_count < 4'(TOUCH_MAX));
  end

  // Count the cycles the entry has spent in its current step, apart from cycles in which it
  // waits for a grant, a tag probe answer, the L2, its acknowledgement or a writeback entry
  // Take the encoding of STEP_COMPLETE from the entry's step list, because a hierarchical enum
  // member does not elaborate here. Only this step holds the grant acknowledgement back.
  localparam logic [3:0] StepComplete = 4'd9;

  logic [3:0] step_now;
  logic [3:0] step_q;
  logic [7:0] step_count;
  logic       outside_wait;

  assign step_now = u_entry.step;
  assign outside_wait = |(port_request & ~port_grant) || probe_out || l2_busy || ack_out ||
      (busy && put_pending) || victim_wait;

  always_ff @(posedge clk) begin
    step_q <= step_now;
    if (rst || !busy || step_now != step_q) step_count <= '0;
    else if (!outside_wait && step_count != 8'hff) step_count <= step_count + 1'b1;
  end

  always_comb begin
    if (!rst) a_step_leaves : assert (step_count < 8'(STEP_BOUND));
    if (!rst && step_q != StepComplete) a_step_own : assert (step_count < 8'(OWN_BOUND));
  end

  // Hold the acknowledgement of a store grant for an entry that may drain until the store
  // buffer has used the line, or 64 cycles after the fill is written
  always_comb begin
    if (!rst && step_now == StepComplete && store && u_entry.oldest && !u_entry.used_seen &&
        !u_entry.error && u_entry.hold_count < 7'd63)
      a_store_ack_held : assert (!ack_request);
  end

  // Count the steps taken since the allocation
  logic [4:0] step_changes;

  always_ff @(posedge clk) begin
    if (rst || !busy) step_changes <= '0;
    else if (step_now != step_q && step_changes != 5'h1f) step_changes <= step_changes + 1'b1;
  end

  always_comb begin
    if (!rst) a_steps_bounded : assert (step_changes < 5'(STEP_CHANGES));
  end

endmodule
