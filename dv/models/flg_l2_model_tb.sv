// L2 model self-test

// The testbench updates its state in program order, and records are only
// partly read, so these two warnings are waived for the whole file.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module flg_l2_model_tb
  import flg_pkg::*;
#(
    parameter int NUM_HARTS = 2,
    parameter int SEED = 7
);

  localparam int Pool = 6;
  localparam int Capacity = 3;
  localparam int Ids = 16;
  localparam int Operations = 4000;
  localparam int StreamLines = 400;
  localparam int LineBits = 2 * BEAT_WIDTH;
  localparam logic [PA_WIDTH-1:0] PoolBase = 56'h1000;
  localparam logic [PA_WIDTH-1:0] StreamBase = 56'h100000;

  typedef logic [LINE_ADDR_WIDTH-1:0] line_t;
  typedef logic [LineBits-1:0] line_data_t;

  typedef struct packed {
    line_data_t  data;
    line_state_e state;
  } cached_t;

  typedef struct packed {
    logic [REQ_OPCODE_WIDTH-1:0] opcode;
    logic [COH_ID_WIDTH-1:0]     id;
    logic [PA_WIDTH-1:0]         addr;
    logic                        beat;
    logic [BEAT_WIDTH-1:0]       data;
    logic [BEAT_BYTES-1:0]       mask;
  } request_beat_t;

  typedef struct packed {
    logic [SRESP_OPCODE_WIDTH-1:0] opcode;
    logic [COH_ID_WIDTH-1:0]       id;
    logic [PA_WIDTH-1:0]           addr;
    logic                          beat;
    logic [BEAT_WIDTH-1:0]         data;
  } snoop_beat_t;

  typedef struct packed {
    logic                  busy;
    logic                  filled;
    logic                  want_m;
    logic                  stream;
    logic                  acking;
    line_t                 line;
    logic [BEAT_WIDTH-1:0] first;
    logic [63:0]           ack_at;
    logic [63:0]           sent_at;
  } mshr_t;

  typedef struct packed {
    logic       busy;
    line_t      line;
    line_data_t data;
  } writeback_t;

  logic                                         clk;
  logic [NUM_HARTS-1:0]                         rst;

  logic [NUM_HARTS-1:0]                         creq_valid;
  logic [NUM_HARTS-1:0]                         creq_ready;
  logic [NUM_HARTS-1:0][  REQ_OPCODE_WIDTH-1:0] creq_opcode;
  logic [NUM_HARTS-1:0][      COH_ID_WIDTH-1:0] creq_id;
  logic [NUM_HARTS-1:0][          PA_WIDTH-1:0] creq_addr;
  logic [NUM_HARTS-1:0]                         creq_beat;
  logic [NUM_HARTS-1:0][        BEAT_WIDTH-1:0] creq_data;
  logic [NUM_HARTS-1:0][        BEAT_BYTES-1:0] creq_mask;
  logic [NUM_HARTS-1:0]                         cresp_valid;
  logic [NUM_HARTS-1:0]                         cresp_ready;
  logic [NUM_HARTS-1:0][ RESP_OPCODE_WIDTH-1:0] cresp_opcode;
  logic [NUM_HARTS-1:0][      COH_ID_WIDTH-1:0] cresp_id;
  logic [NUM_HARTS-1:0]                         cresp_beat;
  logic [NUM_HARTS-1:0][        BEAT_WIDTH-1:0] cresp_data;
  logic [NUM_HARTS-1:0]                         cresp_error;
  logic [NUM_HARTS-1:0]                         snp_valid;
  logic [NUM_HARTS-1:0]                         snp_ready;
  logic [NUM_HARTS-1:0][SNOOP_OPCODE_WIDTH-1:0] snp_opcode;
  logic [NUM_HARTS-1:0][          PA_WIDTH-1:0] snp_addr;
  logic [NUM_HARTS-1:0]                         srsp_valid;
  logic [NUM_HARTS-1:0]                         srsp_ready;
  logic [NUM_HARTS-1:0][SRESP_OPCODE_WIDTH-1:0] srsp_opcode;
  logic [NUM_HARTS-1:0][      COH_ID_WIDTH-1:0] srsp_id;
  logic [NUM_HARTS-1:0][          PA_WIDTH-1:0] srsp_addr;
  logic [NUM_HARTS-1:0]                         srsp_beat;
  logic [NUM_HARTS-1:0][        BEAT_WIDTH-1:0] srsp_data;

  flg_l2_model #(
      .NUM_HARTS(NUM_HARTS),
      .SEED     (SEED)
  ) l2 (
      .clk         (clk),
      .rst         (rst),
      .creq_valid  (creq_valid),
      .creq_ready  (creq_ready),
      .creq_opcode (creq_opcode),
      .creq_id     (creq_id),
      .creq_addr   (creq_addr),
      .creq_beat   (creq_beat),
      .creq_data   (creq_data),
      .creq_mask   (creq_mask),
      .cresp_valid (cresp_valid),
      .cresp_ready (cresp_ready),
      .cresp_opcode(cresp_opcode),
      .cresp_id    (cresp_id),
      .cresp_beat  (cresp_beat),
      .cresp_data  (cresp_data),
      .cresp_error (cresp_error),
      .snp_valid   (snp_valid),
      .snp_ready   (snp_ready),
      .snp_opcode  (snp_opcode),
      .snp_addr    (snp_addr),
      .srsp_valid  (srsp_valid),
      .srsp_ready  (srsp_ready),
      .srsp_opcode (srsp_opcode),
      .srsp_id     (srsp_id),
      .srsp_addr   (srsp_addr),
      .srsp_beat   (srsp_beat),
      .srsp_data   (srsp_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Behavioral L1 state
  cached_t                        cache                 [NUM_HARTS] [           line_t];
  mshr_t                          mshrs                 [NUM_HARTS] [              Ids];
  writeback_t                     writebacks            [NUM_HARTS] [WRITEBACK_ENTRIES];
  request_beat_t                  to_send               [NUM_HARTS] [                $];
  snoop_beat_t                    answers               [NUM_HARTS] [                $];
  line_data_t                     golden                [   line_t];
  int                             agent_seen;
  int                             failures = 0;
  int                             error_grants = 0;
  int                             generate_percent = 0;
  bit                             streaming = 1'b0;
  bit                             checking = 1'b0;
  int                             uncached_answers = 0;
  logic                           uncached_error;
  logic          [BEAT_WIDTH-1:0] uncached_data;
  int                             stream_next;
  int                             stream_done = 0;
  longint                         outstanding_sum;
  longint                         outstanding_cycles;
  int                             min_latency = 1 << 30;
  logic          [          63:0] now;

  function automatic void fail(input string message);
    failures++;
    $display("FAIL: %s", message);
  endfunction

  function automatic bit in_error_line(input line_t line);
    return {line, 6'd0} >= l2.error_base && {line, 6'd0} < l2.error_limit;
  endfunction

  function automatic line_t pool_line(input int index);
    return PoolBase[PA_WIDTH-1:LINE_OFFSET_WIDTH] + line_t'(index);
  endfunction

  function automatic line_data_t golden_value(input line_t line);
    return golden.exists(line) ? golden[line] : l2.default_line(line);
  endfunction

  function automatic int find_mshr(input int hart, input line_t line);
    for (int id = 0; id < Ids; id++)
    if (mshrs[hart][id].busy && mshrs[hart][id].line == line) return id;
    return -1;
  endfunction

  function automatic int free_mshr(input int hart);
    for (int id = 0; id < Ids; id++) if (!mshrs[hart][id].busy) return id;
    return -1;
  endfunction

  function automatic int find_writeback(input int hart, input line_t line);
    for (int entry = 0; entry < WRITEBACK_ENTRIES; entry++)
    if (writebacks[hart][entry].busy && writebacks[hart][entry].line == line) return entry;
    return -1;
  endfunction

  function automatic void send_get(input int hart, input int id, input line_t line,
                                   input bit want_m, input bit stream);
    request_beat_t beat;
    beat = '0;
    beat.opcode = want_m ? REQ_GET_M : REQ_GET_S;
    beat.id = COH_ID_WIDTH'(id);
    beat.addr = {line, 6'd0};
    to_send[hart].push_back(beat);
    mshrs[hart][id] = '0;
    mshrs[hart][id].busy = 1'b1;
    mshrs[hart][id].want_m = want_m;
    mshrs[hart][id].stream = stream;
    mshrs[hart][id].line = line;
    mshrs[hart][id].ack_at = '1;
  endfunction

  // Evict one line that has no open grant, dirty lines through a writeback entry
  function automatic void make_room(input int hart);
    line_t victims[$];
    line_t victim;
    int entry;
    int count;
    request_beat_t beat;
    count = 0;
    foreach (cache[hart][line]) begin
      count++;
      if (find_mshr(hart, line) < 0) victims.push_back(line);
    end
    if (count < Capacity || victims.size() == 0) return;
    victim = victims[$urandom_range(victims.size()-1, 0)];
    if (cache[hart][victim].state == LINE_MODIFIED) begin
      entry = -1;
      for (int index = 0; index < WRITEBACK_ENTRIES; index++)
      if (!writebacks[hart][index].busy) entry = index;
      if (entry < 0) return;
      writebacks[hart][entry].busy = 1'b1;
      writebacks[hart][entry].line = victim;
      writebacks[hart][entry].data = cache[hart][victim].data;
      for (int half = 0; half < 2; half++) begin
        beat = '0;
        beat.opcode = REQ_PUT_M;
        beat.id = COH_ID_WRITEBACK_BASE + COH_ID_WIDTH'(entry);
        beat.addr = {victim, 6'd0};
        beat.beat = half[0];
        beat.data = writebacks[hart][entry].data[half*BEAT_WIDTH+:BEAT_WIDTH];
        to_send[hart].push_back(beat);
      end
    end
    cache[hart].delete(victim);
  endfunction

  // Random load or store of one hart
  function automatic void operate(input int hart);
    line_t line;
    int id;
    int word;
    line = pool_line($urandom_range(Pool - 1, 0));
    if (find_mshr(hart, line) >= 0 || find_writeback(hart, line) >= 0) return;

    if ($urandom_range(1, 0) == 0) begin
      if (cache[hart].exists(line)) begin
        if (cache[hart][line].data != golden_value(line))
          fail($sformatf("hart %0d reads stale data of line %h", hart, line));
        return;
      end
      id = free_mshr(hart);
      if (id >= 0) send_get(hart, id, line, 1'b0, 1'b0);
      return;
    end

    if (cache[hart].exists(
            line
        ) && cache[hart][line].state inside {LINE_EXCLUSIVE, LINE_MODIFIED}) begin
      word = $urandom_range(7, 0);
      cache[hart][line].data[word*64+:64] = {$urandom, $urandom};
      cache[hart][line].state = LINE_MODIFIED;
      golden[line] = cache[hart][line].data;
      return;
    end
    id = free_mshr(hart);
    if (id >= 0) send_get(hart, id, line, 1'b1, 1'b0);
  endfunction

  // Answer a snoop in order
  function automatic void snoop(input int hart, input logic [SNOOP_OPCODE_WIDTH-1:0] opcode,
                                input line_t line);
    snoop_beat_t beat;
    line_data_t data;
    int id;
    int entry;
    bit with_data;
    id = find_mshr(hart, line);
    if (id >= 0 && mshrs[hart][id].filled)
      fail($sformatf("hart %0d snooped between grant and acknowledgement", hart));
    entry = find_writeback(hart, line);
    with_data = 1'b0;
    if (cache[hart].exists(line)) begin
      if (cache[hart][line].state == LINE_MODIFIED) begin
        with_data = 1'b1;
        data = cache[hart][line].data;
      end
      if (opcode == SNOOP_INVALIDATE) cache[hart].delete(line);
      else cache[hart][line].state = LINE_SHARED;
    end else if (entry >= 0) begin
      with_data = 1'b1;
      data = writebacks[hart][entry].data;
    end
    for (int half = 0; half < (with_data ? 2 : 1); half++) begin
      beat = '0;
      beat.opcode = with_data ? SRESP_ACK_DATA : SRESP_ACK;
      beat.addr = {line, 6'd0};
      beat.beat = half[0];
      if (with_data) beat.data = data[half*BEAT_WIDTH+:BEAT_WIDTH];
      answers[hart].push_back(beat);
    end
  endfunction

  // Take one response beat
  function automatic void respond(input int hart);
    int id;
    line_t line;
    line_data_t data;
    snoop_beat_t ack;
    id = int'(cresp_id[hart]);
    case (cresp_opcode[hart])
      RESP_PUT_ACK: begin
        writebacks[hart][id-int'(COH_ID_WRITEBACK_BASE)].busy = 1'b0;
      end
      RESP_UNCACHED_DATA, RESP_UNCACHED_ACK: begin
        uncached_answers++;
        uncached_error = cresp_error[hart];
        uncached_data  = cresp_data[hart];
      end
      RESP_DATA_S, RESP_DATA_E, RESP_DATA_M, RESP_UPGRADE: begin
        if (checking) return;
        if (!mshrs[hart][id].busy || mshrs[hart][id].filled || mshrs[hart][id].acking) begin
          fail($sformatf("hart %0d response for idle MSHR %0d", hart, id));
          return;
        end
        if (!cresp_beat[hart]) begin
          mshrs[hart][id].first = cresp_data[hart];
          if (now - mshrs[hart][id].sent_at < 64'(min_latency))
            min_latency = int'(now - mshrs[hart][id].sent_at);
          return;
        end
        line = mshrs[hart][id].line;
        data = {cresp_data[hart], mshrs[hart][id].first};

        // Install nothing for a failed Get and acknowledge at once
        if (cresp_error[hart]) begin
          error_grants++;
          if (!in_error_line(line))
            fail($sformatf("hart %0d error response for line %h", hart, line));
          mshrs[hart][id].filled = 1'b1;
          mshrs[hart][id].ack_at = now;
          return;
        end
        if (in_error_line(line))
          fail($sformatf("hart %0d line %h granted without an error", hart, line));
        if (mshrs[hart][id].stream) begin
          stream_done++;
          mshrs[hart][id].acking = 1'b1;
          ack = '0;
          ack.opcode = SRESP_GRANT_ACK;
          ack.id = COH_ID_WIDTH'(id);
          ack.addr = {line, 6'd0};
          answers[hart].push_back(ack);
          return;
        end
        if (data != golden_value(line))
          fail($sformatf("hart %0d filled stale data for line %h", hart, line));
        if (mshrs[hart][id].want_m && cresp_opcode[hart] != RESP_DATA_M)
          fail($sformatf("hart %0d GetM answered with opcode %0d", hart, cresp_opcode[hart]));
        make_room(hart);
        cache[hart][line].data = data;
        cache[hart][line].state = cresp_opcode[hart] == RESP_DATA_S ? LINE_SHARED :
            cresp_opcode[hart] == RESP_DATA_E ? LINE_EXCLUSIVE : LINE_MODIFIED;
        mshrs[hart][id].filled = 1'b1;
        mshrs[hart][id].ack_at = now + 64'($urandom_range(12, 0));
      end
      default: fail($sformatf("hart %0d unexpected response opcode %0d", hart, cresp_opcode[hart]));
    endcase
  endfunction

  always @(posedge clk) begin
    request_beat_t request;
    snoop_beat_t answer;
    snoop_beat_t ack;
    int busy;
    int id;
    now++;

    // Follow the other agent's writes
    while (agent_seen < l2.agent_log_size()) begin
      golden[l2.agent_log[agent_seen].line] = l2.agent_log[agent_seen].data;
      agent_seen++;
    end

    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      if (rst[hart]) begin
        creq_valid[hart]  <= 1'b0;
        srsp_valid[hart]  <= 1'b0;
        cresp_ready[hart] <= 1'b0;
        snp_ready[hart]   <= 1'b0;
        continue;
      end

      // Take transfers
      if (creq_valid[hart] && creq_ready[hart]) begin
        request = to_send[hart].pop_front();
        if (request.opcode inside {REQ_GET_S, REQ_GET_M} && int'(request.id) < Ids)
          mshrs[hart][int'(request.id)].sent_at = now;
      end
      if (srsp_valid[hart] && srsp_ready[hart]) begin
        answer = answers[hart].pop_front();
        if (answer.opcode == SRESP_GRANT_ACK && int'(answer.id) < Ids)
          mshrs[hart][int'(answer.id)] = '0;
      end
      if (cresp_valid[hart] && cresp_ready[hart]) respond(hart);
      if (snp_valid[hart] && snp_ready[hart])
        snoop(hart, snp_opcode[hart], snp_addr[hart][PA_WIDTH-1:6]);

      // Send held acknowledgements
      for (id = 0; id < Ids; id++) begin
        if (mshrs[hart][id].busy && mshrs[hart][id].filled && !mshrs[hart][id].acking &&
            now >= mshrs[hart][id].ack_at) begin
          ack = '0;
          ack.opcode = SRESP_GRANT_ACK;
          ack.id = COH_ID_WIDTH'(id);
          ack.addr = {mshrs[hart][id].line, 6'd0};
          answers[hart].push_back(ack);
          mshrs[hart][id].acking = 1'b1;
        end
      end

      // Start new work
      if (streaming && hart == 0) begin
        busy = 0;
        for (id = 0; id < Ids; id++) busy += int'(mshrs[hart][id].busy);
        outstanding_sum += longint'(busy);
        outstanding_cycles++;
        id = free_mshr(hart);
        if (id >= 0 && stream_next < StreamLines) begin
          send_get(hart, id, StreamBase[PA_WIDTH-1:6] + line_t'(stream_next), 1'b0, 1'b1);
          stream_next++;
        end
      end else if ($urandom_range(99, 0) < generate_percent) begin
        operate(hart);
      end

      // Drive the channels
      if (!(creq_valid[hart] && !creq_ready[hart])) begin
        creq_valid[hart] <= to_send[hart].size() > 0;
        if (to_send[hart].size() > 0) begin
          request = to_send[hart][0];
          creq_opcode[hart] <= request.opcode;
          creq_id[hart] <= request.id;
          creq_addr[hart] <= request.addr;
          creq_beat[hart] <= request.beat;
          creq_data[hart] <= request.data;
          creq_mask[hart] <= request.mask;
        end
      end
      if (answers[hart].size() > 0) begin
        answer = answers[hart][0];
        srsp_valid[hart] <= 1'b1;
        srsp_opcode[hart] <= answer.opcode;
        srsp_id[hart] <= answer.id;
        srsp_addr[hart] <= answer.addr;
        srsp_beat[hart] <= answer.beat;
        srsp_data[hart] <= answer.data;
      end else begin
        srsp_valid[hart] <= 1'b0;
      end
      cresp_ready[hart] <= $urandom_range(9, 0) != 0;
      snp_ready[hart]   <= $urandom_range(4, 0) != 0;
    end
  end

  function automatic bit idle();
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      if (to_send[hart].size() > 0 || answers[hart].size() > 0) return 1'b0;
      for (int id = 0; id < Ids; id++) if (mshrs[hart][id].busy) return 1'b0;
      for (int entry = 0; entry < WRITEBACK_ENTRIES; entry++)
      if (writebacks[hart][entry].busy) return 1'b0;
    end
    return l2.transactions.num() == 0;
  endfunction

  task automatic drain();
    int waited;
    waited = 0;
    while (!idle() && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!idle()) begin
      fail("traffic did not drain");
      for (int hart = 0; hart < NUM_HARTS; hart++) begin
        $display(
            "  hart %0d: to_send %0d answers %0d pending %0d responses %0d snoops %0d snooped %0d",
            hart, to_send[hart].size(), answers[hart].size(), l2.pending[hart].size(),
            l2.responses[hart].size(), l2.snoops[hart].size(), l2.snooped[hart].size());
        for (int id = 0; id < Ids; id++)
        if (mshrs[hart][id].busy)
          $display(
              "  mshr %0d line %h filled %0d", id, mshrs[hart][id].line, mshrs[hart][id].filled
          );
      end
      $display("  transactions %0d", l2.transactions.num());
    end
  endtask

  // Compare every pool line with its owner or with memory
  task automatic check_memory(input string phase);
    line_t line;
    bit owned;
    for (int index = 0; index < Pool; index++) begin
      line  = pool_line(index);
      owned = 1'b0;
      for (int hart = 0; hart < NUM_HARTS; hart++) begin
        if (cache[hart].exists(line) && cache[hart][line].state == LINE_MODIFIED) begin
          owned = 1'b1;
          if (cache[hart][line].data != golden_value(line))
            fail($sformatf("%s: owner copy of %h differs", phase, line));
        end
      end
      if (!owned && l2.backdoor_read_line(line) != golden_value(line))
        fail($sformatf("%s: memory of line %h differs", phase, line));
    end
    $display("%s: memory checked", phase);
  endtask

  // Send one uncached access on hart 0 and wait for its answer
  task automatic uncached_access(input request_beat_t request);
    int answers_at_start;
    answers_at_start = uncached_answers;
    to_send[0].push_back(request);
    repeat (l2.latency + 20) @(posedge clk);
    if (uncached_answers != answers_at_start + 1) fail("uncached access not answered");
    else if (uncached_error) fail("uncached access answered with an error");
  endtask

  task automatic expect_violation(input string name, input int hart, input snoop_beat_t answer,
                                  input bit on_request, input request_beat_t request);
    int errors_at_start;
    errors_at_start = l2.protocol_errors;
    if (on_request) to_send[hart].push_back(request);
    else answers[hart].push_back(answer);
    repeat (l2.latency + 20) @(posedge clk);
    if (l2.protocol_errors == errors_at_start) fail($sformatf("checker missed: %s", name));
    else $display("checker caught: %s", name);
  endtask

  initial begin
    int seed;
    snoop_beat_t answer;
    request_beat_t request;
    seed = SEED + 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    agent_seen = 0;
    stream_next = 0;
    outstanding_sum = 0;
    outstanding_cycles = 0;
    now = '0;
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      for (int id = 0; id < Ids; id++) mshrs[hart][id] = '0;
      for (int entry = 0; entry < WRITEBACK_ENTRIES; entry++) writebacks[hart][entry] = '0;
    end
    rst = '1;
    repeat (5) @(posedge clk);
    rst = '0;

    // Random coherent traffic with backpressure and the other agent
    $display("phase 1: random traffic on %0d harts", NUM_HARTS);
    l2.latency = 12;
    l2.creq_stall_percent = 30;
    l2.resp_gap_percent = 30;
    l2.snoop_gap_percent = 30;
    l2.agent_per_mille = 20;
    l2.agent_base = PoolBase;
    l2.agent_lines = Pool - 1;
    l2.error_base = {pool_line(Pool - 1), 6'd0};
    l2.error_limit = {pool_line(Pool - 1) + line_t'(1), 6'd0};
    generate_percent = 40;
    repeat (Operations) @(posedge clk);
    generate_percent = 0;
    drain();
    if (error_grants == 0) fail("no error response seen");
    l2.error_limit = '0;
    check_memory("phase 1");
    $display(
        "phase 1: %0d gets, %0d puts, %0d stale puts, %0d snoops, %0d agent writes, %0d errors",
        l2.gets_served, l2.puts_served, l2.stale_puts, l2.snoops_sent, l2.agent_log_size(),
        error_grants);
    if (l2.stale_puts == 0) $display("phase 1: note, no PutM raced a snoop");

    // Reset one hart in mid-traffic
    $display("phase 2: reset of hart 0 under traffic");
    generate_percent = 40;
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst[0] = 1'b1;

    // Drop dirty lines of hart 0 from the golden copy before the model sees the reset
    for (int index = 0; index < Pool; index++) begin
      line_t line;
      bit dirty;
      line = pool_line(index);
      dirty = find_writeback(0, line) >= 0 ||
          (cache[0].exists(line) && cache[0][line].state == LINE_MODIFIED);
      foreach (answers[0][position]) begin
        if (answers[0][position].opcode == SRESP_ACK_DATA && answers[0][position].addr[PA_WIDTH-1:6] == line)
          dirty = 1'b1;
      end
      if (dirty && !cache[1].exists(line)) golden[line] = l2.backdoor_read_line(line);
    end
    cache[0].delete();
    to_send[0].delete();
    answers[0].delete();
    for (int id = 0; id < Ids; id++) mshrs[0][id] = '0;
    for (int entry = 0; entry < WRITEBACK_ENTRIES; entry++) writebacks[0][entry] = '0;
    repeat (2) @(posedge clk);
    rst[0] = 1'b0;
    repeat (1000) @(posedge clk);
    generate_percent   = 0;
    l2.agent_per_mille = 0;
    drain();
    check_memory("phase 2");

    // Streaming misses against the 40-cycle latency
    $display("phase 3: streaming misses");
    l2.latency = 40;
    l2.creq_stall_percent = 0;
    l2.resp_gap_percent = 0;
    min_latency = 1 << 30;
    streaming = 1'b1;
    while (stream_done < StreamLines) @(posedge clk);
    streaming = 1'b0;
    $display("phase 3: average outstanding %0.2f, minimum latency %0d",
             real'(outstanding_sum) / real'(outstanding_cycles), min_latency);
    if (min_latency < 40) fail($sformatf("response after %0d cycles, latency is 40", min_latency));
    drain();
    if (l2.protocol_errors != 0)
      fail($sformatf("%0d protocol errors in legal traffic", l2.protocol_errors));

    // Uncached accesses to I/O and non-cacheable memory
    $display("phase 4: uncached accesses");
    request = '0;
    request.opcode = REQ_UNCACHED_WRITE;
    request.id = COH_ID_UNCACHED;
    request.addr = 56'h1000_0048;
    request.mask = 32'h0000_0F00;
    request.data = BEAT_WIDTH'(64'h5A5A_1234) << 64;
    uncached_access(request);
    request.opcode = REQ_UNCACHED_READ;
    request.data   = '0;
    uncached_access(request);
    if (uncached_data[64+:32] != 32'h5A5A_1234)
      fail($sformatf("device read returned %h", uncached_data[64+:32]));
    if (l2.device_writes != 1 || l2.device_reads != 1 || l2.device_log.size() != 2)
      fail($sformatf(
           "device log has %0d writes, %0d reads and %0d entries",
           l2.device_writes,
           l2.device_reads,
           l2.device_log.size()
           ));
    else if (!l2.device_log[0].write || l2.device_log[1].write ||
             l2.device_log[0].addr != request.addr || l2.device_log[0].mask != request.mask ||
             l2.device_log[0].data[64+:32] != 32'h5A5A_1234)
      fail("device log entries differ from the accesses");
    request.opcode = REQ_UNCACHED_WRITE;
    request.addr   = 56'h2000_0004;
    request.mask   = 32'h0000_00F0;
    request.data   = BEAT_WIDTH'(64'h7777_8888) << 32;
    uncached_access(request);
    if (l2.device_log.size() != 2) fail("non-cacheable write logged as a device access");
    if (l2.protocol_errors != 0)
      fail($sformatf("%0d protocol errors in legal uncached traffic", l2.protocol_errors));

    // Forbidden messages
    $display("phase 5: checker");
    checking = 1'b1;
    answer = '0;
    request = '0;
    answer.opcode = SRESP_GRANT_ACK;
    answer.id = 5'd3;
    expect_violation("grant acknowledgement with no grant", 1, answer, 1'b0, request);
    answer.opcode = SRESP_ACK;
    answer.addr   = 56'h7000;
    expect_violation("snoop response with no snoop", 1, answer, 1'b0, request);
    request.opcode = REQ_PUT_M;
    request.id = COH_ID_WRITEBACK_BASE;
    request.addr = 56'h9000;
    request.beat = 1'b1;
    expect_violation("PutM beat 1 first", 1, answer, 1'b1, request);
    request.beat = 1'b0;
    to_send[1].push_back(request);
    request.beat = 1'b1;
    expect_violation("PutM from a hart that is not the owner", 1, answer, 1'b1, request);
    request = '0;
    request.opcode = REQ_GET_S;
    request.id = 5'd20;
    request.addr = 56'hA000;
    expect_violation("Get with a writeback id", 1, answer, 1'b1, request);
    request.id   = 5'd4;
    request.addr = 56'hB000;
    to_send[1].push_back(request);
    expect_violation("Get with an id in use", 1, answer, 1'b1, request);
    request.id   = 5'd6;
    request.addr = 56'h1000_0000;
    expect_violation("Get outside cacheable memory", 1, answer, 1'b1, request);
    request.opcode = REQ_UNCACHED_READ;
    request.id = COH_ID_UNCACHED;
    request.addr = 56'hC000;
    request.mask = 32'h0000_0001;
    expect_violation("uncached access to cacheable memory", 1, answer, 1'b1, request);
    request.addr = 56'h1000_0010;
    request.mask = 32'h0000_00FF;
    expect_violation("uncached byte mask below the address", 1, answer, 1'b1, request);

    if (failures == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL: timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
