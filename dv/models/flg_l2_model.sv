// Directory-based MESI L2 model

// The model keeps its state in variables updated in program order, so blocking
// assignments in the clocked process are intended. Packed records are only
// partly read by each helper.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module flg_l2_model
  import flg_pkg::*;
#(
    parameter int NUM_HARTS = 1,
    parameter int LATENCY = 40,
    parameter int SEED = 1,
    parameter int GRANT_ACK_LIMIT = 128,
    parameter int STALL_LIMIT = 256,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_BASE = PMA_BASE_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PA_WIDTH-1:0] PMA_LIMIT = PMA_LIMIT_DEFAULT,
    parameter logic [PMA_REGIONS-1:0][PMA_CLASS_WIDTH-1:0] PMA_CLASS = PMA_CLASS_DEFAULT
) (
    input logic                 clk,
    input logic [NUM_HARTS-1:0] rst,

    // Request channel
    input  logic [NUM_HARTS-1:0]                       creq_valid,
    output logic [NUM_HARTS-1:0]                       creq_ready,
    input  logic [NUM_HARTS-1:0][REQ_OPCODE_WIDTH-1:0] creq_opcode,
    input  logic [NUM_HARTS-1:0][    COH_ID_WIDTH-1:0] creq_id,
    input  logic [NUM_HARTS-1:0][        PA_WIDTH-1:0] creq_addr,
    input  logic [NUM_HARTS-1:0]                       creq_beat,
    input  logic [NUM_HARTS-1:0][      BEAT_WIDTH-1:0] creq_data,
    input  logic [NUM_HARTS-1:0][      BEAT_BYTES-1:0] creq_mask,

    // Response channel
    output logic [NUM_HARTS-1:0]                        cresp_valid,
    input  logic [NUM_HARTS-1:0]                        cresp_ready,
    output logic [NUM_HARTS-1:0][RESP_OPCODE_WIDTH-1:0] cresp_opcode,
    output logic [NUM_HARTS-1:0][     COH_ID_WIDTH-1:0] cresp_id,
    output logic [NUM_HARTS-1:0]                        cresp_beat,
    output logic [NUM_HARTS-1:0][       BEAT_WIDTH-1:0] cresp_data,
    output logic [NUM_HARTS-1:0]                        cresp_error,

    // Snoop channel
    output logic [NUM_HARTS-1:0]                         snp_valid,
    input  logic [NUM_HARTS-1:0]                         snp_ready,
    output logic [NUM_HARTS-1:0][SNOOP_OPCODE_WIDTH-1:0] snp_opcode,
    output logic [NUM_HARTS-1:0][          PA_WIDTH-1:0] snp_addr,

    // Snoop response channel
    input  logic [NUM_HARTS-1:0]                         srsp_valid,
    output logic [NUM_HARTS-1:0]                         srsp_ready,
    input  logic [NUM_HARTS-1:0][SRESP_OPCODE_WIDTH-1:0] srsp_opcode,
    input  logic [NUM_HARTS-1:0][      COH_ID_WIDTH-1:0] srsp_id,
    input  logic [NUM_HARTS-1:0][          PA_WIDTH-1:0] srsp_addr,
    input  logic [NUM_HARTS-1:0]                         srsp_beat,
    input  logic [NUM_HARTS-1:0][        BEAT_WIDTH-1:0] srsp_data
);

  localparam int LineBits = 2 * BEAT_WIDTH;
  localparam int HartWidth = 8;
  localparam int AgentHart = NUM_HARTS;
  localparam int GetIds = MAX_MSHRS;
  localparam int BeatSelectBit = 5;

  typedef logic [LINE_ADDR_WIDTH-1:0] line_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [HartWidth+LINE_ADDR_WIDTH-1:0] hart_line_t;

  typedef enum logic [1:0] {
    TXN_GET_S,
    TXN_GET_M,
    TXN_AGENT_READ,
    TXN_AGENT_WRITE
  } txn_kind_e;

  typedef struct packed {
    logic [REQ_OPCODE_WIDTH-1:0] opcode;
    logic [COH_ID_WIDTH-1:0]     id;
    logic [PA_WIDTH-1:0]         addr;
    line_data_t                  data;
    logic [BEAT_BYTES-1:0]       mask;
    logic [63:0]                 due;
    logic                        held;
  } request_t;

  typedef struct packed {
    logic [RESP_OPCODE_WIDTH-1:0] opcode;
    logic [COH_ID_WIDTH-1:0]      id;
    logic                         error;
    logic                         two_beats;
    logic                         grant;
    line_t                        line;
    int                           txn;
    line_data_t                   data;
  } response_t;

  typedef struct packed {
    logic [SNOOP_OPCODE_WIDTH-1:0] opcode;
    line_t                         line;
    logic                          owner;
    int                            txn;
  } snoop_t;

  typedef struct packed {
    txn_kind_e               kind;
    logic [HartWidth-1:0]    requester;
    logic [COH_ID_WIDTH-1:0] id;
    line_t                   line;
    int                      waiting;
    logic                    error;
    logic                    dropped;
    logic                    granted;
    logic                    upgrade;
  } transaction_t;

  typedef enum logic [1:0] {
    GRANTED_S,
    GRANTED_E,
    GRANTED_M
  } grant_state_e;

  typedef struct packed {
    logic                 owned;
    logic [HartWidth-1:0] owner;
    logic [NUM_HARTS-1:0] sharers;
  } dir_entry_t;

  typedef struct packed {
    logic [63:0]           cycle;
    line_t                 line;
    logic [LINE_BYTES-1:0] mask;
    line_data_t            data;
  } agent_write_t;

  typedef struct packed {
    logic [63:0]          cycle;
    logic [HartWidth-1:0] hart;
    line_t                line;
    line_data_t           data;
  } owner_write_t;

  typedef struct packed {
    logic [63:0]           cycle;
    int                    hart;
    logic                  write;
    logic [PA_WIDTH-1:0]   addr;
    logic [BEAT_BYTES-1:0] mask;
    logic [BEAT_WIDTH-1:0] data;
  } device_access_t;

  // Knobs, written by tests before or during a run
  int                                 latency = LATENCY;
  int                                 creq_stall_percent = 0;
  int                                 resp_gap_percent = 0;
  int                                 resp_batch = 0;
  int                                 snoop_gap_percent = 0;
  int                                 agent_per_mille = 0;
  int                                 agent_write_percent = 50;
  int                                 agent_change_percent = 25;
  int                                 agent_target = -1;
  logic           [     PA_WIDTH-1:0] agent_base = '0;
  int                                 agent_lines = 0;
  logic           [     PA_WIDTH-1:0] error_base = '0;
  logic           [     PA_WIDTH-1:0] error_limit = '0;
  int                                 grant_ack_limit = GRANT_ACK_LIMIT;
  int                                 stall_limit = STALL_LIMIT;
  int                                 put_error_percent = 0;
  int                                 upgrade_percent = 0;
  int                                 agent_put_percent = 0;
  int                                 latency_max = 0;
  bit                                 creq_closed = 1'b0;

  // Cycle until which a Get for the line is not served, set by tests to hold a grant back
  logic           [             63:0] get_hold_until                    [     line_t];

  // Set by the testbench for each Get id whose L1 still holds its line in S
  bit                                 upgrade_held                      [  NUM_HARTS] [GetIds];

  // Set by the testbench to check snoop answers of owned lines against their dirtiness. The
  // testbench refreshes line_may_be_written before each edge for the line on srsp_addr: set when
  // a store or atomic of the hart may have written the line since its grant.
  bit                                 dirty_check                       [  NUM_HARTS];
  bit                                 line_may_be_written               [  NUM_HARTS];

  // Set by the testbench before each edge in which it closes the snoop response channel in
  // front of the model while the L1 offers a snoop response. The model sees neither that
  // srsp_valid nor the low srsp_ready, and leaves the cycle out of the grant acknowledgement count.
  bit                                 srsp_stalled                      [  NUM_HARTS];

  // Results read by tests
  int                                 protocol_errors = 0;
  int                                 gets_served = 0;
  int                                 puts_served = 0;
  int                                 stale_puts = 0;
  int                                 snoops_sent = 0;
  int                                 uncached_served = 0;
  int                                 put_errors_sent = 0;
  int                                 getm_errors_sent = 0;
  int                                 uncached_write_errors_sent = 0;
  int                                 upgrades_sent = 0;
  int                                 clean_owner_snoops = 0;
  int                                 dirty_owner_snoops = 0;
  int                                 grants_acknowledged = 0;
  int                                 ack_wait_peak = 0;
  agent_write_t                       agent_log                         [          $];
  device_access_t                     device_log                        [          $];
  owner_write_t                       owner_log                         [          $];
  int                                 device_reads = 0;
  int                                 device_writes = 0;
  logic           [LINE_ADDR_WIDTH:0] agent_requests                    [          $];

  // Memory and directory
  line_data_t                         memory                            [     line_t];
  dir_entry_t                         directory                         [     line_t];
  int                                 line_txn                          [     line_t];
  transaction_t                       transactions                      [int];
  int                                 next_txn = 1;

  // Per-hart traffic
  request_t                           pending                           [  NUM_HARTS] [     $];
  response_t                          responses                         [  NUM_HARTS] [     $];
  snoop_t                             snoops                            [  NUM_HARTS] [     $];
  snoop_t                             snooped                           [  NUM_HARTS] [     $];
  logic                               response_second                   [  NUM_HARTS];
  bit                                 batch_open                        [  NUM_HARTS];
  longint                             batch_wait                        [  NUM_HARTS];
  bit                                 held_first                        [  NUM_HARTS];
  logic                               put_half                          [  NUM_HARTS];
  request_t                           put_first                         [  NUM_HARTS];
  logic                               srsp_half                         [  NUM_HARTS];
  logic           [   BEAT_WIDTH-1:0] srsp_first                        [  NUM_HARTS];
  logic           [             31:0] ids_in_use                        [  NUM_HARTS];
  logic           [       GetIds-1:0] ack_pending                       [  NUM_HARTS];
  line_t                              ack_line                          [  NUM_HARTS] [GetIds];
  int                                 ack_txn                           [  NUM_HARTS] [GetIds];
  logic           [             63:0] ack_since                         [  NUM_HARTS] [GetIds];
  int                                 ack_age                           [  NUM_HARTS] [GetIds];
  int                                 get_open                          [hart_line_t];
  int                                 put_open                          [hart_line_t];
  bit                                 put_permitted                     [hart_line_t];
  bit                                 writeback_answers                 [hart_line_t];
  grant_state_e                       granted_state                     [hart_line_t];
  int                                 snoop_stall                       [  NUM_HARTS];
  int                                 resp_stall                        [  NUM_HARTS];
  logic           [             63:0] cycle;

  // Previous request-channel sample for the stability check
  logic                               creq_held                         [  NUM_HARTS];
  request_t                           creq_last                         [  NUM_HARTS];
  logic                               creq_last_beat                    [  NUM_HARTS];

  initial begin
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle = '0;
    foreach (upgrade_held[hart, id]) upgrade_held[hart][id] = 1'b0;
    foreach (dirty_check[hart]) begin
      dirty_check[hart] = 1'b0;
      line_may_be_written[hart] = 1'b0;
      srsp_stalled[hart] = 1'b0;
    end
  end

  function automatic logic [63:0] due_delay();
    int delay;
    delay = latency;
    if (latency_max > latency) delay = int'($urandom_range(latency_max, latency));
    delay = delay > 1 ? delay - 1 : 0;
    return 64'(delay);
  endfunction

  function automatic hart_line_t key(input int hart, input line_t line);
    return {hart[HartWidth-1:0], line};
  endfunction

  function automatic bit chance(input int percent);
    return percent > 0 && int'($urandom_range(99, 0)) < percent;
  endfunction

  function automatic void violation(input int hart, input string message);
    protocol_errors++;
    $error("flg_l2_model: hart %0d: %s", hart, message);
  endfunction

  // Memory contents of a line never written, also used by the reference model
  function automatic line_data_t default_line(input line_t line);
    line_data_t data;
    for (int word = 0; word < LINE_BYTES / BYTES_PER_WORD; word++) begin
      data[word*WORD_WIDTH+:WORD_WIDTH] = {line[31:0], 24'h5a5a5a, 5'd0, word[2:0]};
    end
    return data;
  endfunction

  function automatic line_data_t read_line(input line_t line);
    return memory.exists(line) ? memory[line] : default_line(line);
  endfunction

  // Backdoor access
  task automatic backdoor_write_line(input line_t line, input line_data_t data);
    memory[line] = data;
  endtask

  function automatic line_data_t backdoor_read_line(input line_t line);
    return read_line(line);
  endfunction

  task automatic backdoor_write_word(input logic [PA_WIDTH-1:0] addr,
                                     input logic [WORD_WIDTH-1:0] data,
                                     input logic [BYTES_PER_WORD-1:0] byte_mask);
    line_t line;
    line_data_t contents;
    int base;
    line = addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    contents = read_line(line);
    base = int'(addr[LINE_OFFSET_WIDTH-1:3]) * BYTES_PER_WORD;
    for (int b = 0; b < BYTES_PER_WORD; b++) begin
      if (byte_mask[b]) contents[(base+b)*8+:8] = data[b*8+:8];
    end
    memory[line] = contents;
  endtask

  function automatic logic [WORD_WIDTH-1:0] backdoor_read_word(input logic [PA_WIDTH-1:0] addr);
    line_data_t contents;
    contents = read_line(addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]);
    return contents[int'(addr[LINE_OFFSET_WIDTH-1:3])*WORD_WIDTH+:WORD_WIDTH];
  endfunction

  // Record memory written with an owner's data, in the order the L2 serialized it
  function automatic void log_owner_write(input int hart, input line_t line);
    owner_write_t change;
    change.cycle = cycle;
    change.hart  = hart[HartWidth-1:0];
    change.line  = line;
    change.data  = memory[line];
    owner_log.push_back(change);
  endfunction

  function automatic int agent_log_size();
    return agent_log.size();
  endfunction

  function automatic bit in_error_region(input logic [PA_WIDTH-1:0] addr);
    return addr >= error_base && addr < error_limit;
  endfunction

  // Class an address by the PMA map of the block
  function automatic pma_class_e region_class(input logic [PA_WIDTH-1:0] addr);
    for (int r = 0; r < PMA_REGIONS; r++) begin
      if (addr >= PMA_BASE[r] && addr < PMA_LIMIT[r]) return pma_class_e'(PMA_CLASS[r]);
    end
    return PMA_NONE;
  endfunction

  // Log an access that reaches a device
  function automatic void device_access(input int hart, input request_t request);
    device_access_t access;
    access.cycle = cycle;
    access.hart  = hart;
    access.write = request.opcode == REQ_UNCACHED_WRITE;
    access.addr  = request.addr;
    access.mask  = request.mask;
    access.data  = request.data[BEAT_WIDTH-1:0];
    device_log.push_back(access);
    if (access.write) device_writes++;
    else device_reads++;
  endfunction

  // Check that the bytes of an uncached access start at its address
  function automatic bit uncached_mask_ok(input request_t request);
    int first;
    first = int'(request.addr[BeatSelectBit-1:0]);
    if (!request.mask[first]) return 1'b0;
    for (int b = 0; b < first; b++) if (request.mask[b]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic dir_entry_t lookup(input line_t line);
    return directory.exists(line) ? directory[line] : '0;
  endfunction

  function automatic bit holds(input dir_entry_t entry, input int hart);
    return (entry.owned && int'(entry.owner) == hart) || entry.sharers[hart];
  endfunction

  // Queue a snoop and count it against the transaction
  function automatic void send_snoop(input int hart, input logic [SNOOP_OPCODE_WIDTH-1:0] opcode,
                                     input line_t line, input logic owner, input int txn);
    snoop_t snoop;
    snoop.opcode = opcode;
    snoop.line = line;
    snoop.owner = owner;
    snoop.txn = txn;
    snoops[hart].push_back(snoop);
    transactions[txn].waiting++;
    snoops_sent++;
  endfunction

  function automatic void release_line(input int txn);
    line_t line;
    line = transactions[txn].line;
    if (line_txn.exists(line) && line_txn[line] == txn) line_txn.delete(line);
    transactions.delete(txn);
  endfunction

  // Open a transaction on a free line and send its snoops
  function automatic int start_transaction(input txn_kind_e kind, input int requester,
                                           input logic [COH_ID_WIDTH-1:0] id, input line_t line,
                                           input logic error, input logic held = 1'b0);
    transaction_t txn;
    dir_entry_t entry;
    int number;
    number = next_txn++;
    txn = '0;
    txn.kind = kind;
    txn.requester = requester[HartWidth-1:0];
    txn.id = id;
    txn.line = line;
    txn.error = error;
    transactions[number] = txn;
    line_txn[line] = number;
    if (error) return number;

    entry = lookup(line);

    // Answer an upgrade without data when the requester is a sharer that still holds the line
    if (kind == TXN_GET_M && requester < NUM_HARTS && held && entry.sharers[requester] && chance(
            upgrade_percent
        ))
      transactions[number].upgrade = 1'b1;

    // Drop stale presence of the requester
    if (requester < NUM_HARTS) begin
      if (entry.owned && int'(entry.owner) == requester) entry.owned = 1'b0;
      entry.sharers[requester] = 1'b0;
    end

    case (kind)
      TXN_GET_S, TXN_AGENT_READ: begin
        if (entry.owned) begin
          send_snoop(int'(entry.owner), SNOOP_DOWNGRADE, line, 1'b1, number);
          entry.sharers[int'(entry.owner)] = 1'b1;
          entry.owned = 1'b0;
        end
        if (kind == TXN_GET_S) begin
          if (entry.sharers == '0) begin
            entry.owned = 1'b1;
            entry.owner = requester[HartWidth-1:0];
          end else begin
            entry.sharers[requester] = 1'b1;
          end
        end
      end
      default: begin
        for (int hart = 0; hart < NUM_HARTS; hart++) begin
          if (entry.sharers[hart]) send_snoop(hart, SNOOP_INVALIDATE, line, 1'b0, number);
        end
        if (entry.owned) send_snoop(int'(entry.owner), SNOOP_INVALIDATE, line, 1'b1, number);
        entry = '0;
        if (kind == TXN_GET_M) begin
          entry.owned = 1'b1;
          entry.owner = requester[HartWidth-1:0];
        end
      end
    endcase
    directory[line] = entry;
    return number;
  endfunction

  // Grant or finish a transaction whose snoops are all answered
  function automatic void finish_snooping(input int number);
    transaction_t txn;
    response_t response;
    dir_entry_t entry;
    line_data_t data;
    agent_write_t change;
    txn = transactions[number];
    if (txn.dropped) begin
      release_line(number);
      return;
    end

    if (txn.kind == TXN_AGENT_WRITE) begin
      data = read_line(txn.line);
      change.cycle = cycle;
      change.line = txn.line;
      change.mask = '0;
      // A zero change rate makes the write a read-for-ownership that changes no byte
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (chance(agent_change_percent)) begin
          change.mask[b] = 1'b1;
          data[b*8+:8]   = 8'($urandom);
        end
      end
      change.data = data;
      memory[txn.line] = data;
      agent_log.push_back(change);
      release_line(number);
      return;
    end

    if (txn.kind == TXN_AGENT_READ) begin
      release_line(number);
      return;
    end

    entry = lookup(txn.line);
    response = '0;
    response.id = txn.id;
    response.error = txn.error;
    response.two_beats = 1'b1;
    response.grant = 1'b1;
    response.line = txn.line;
    response.txn = number;
    if (txn.error && txn.kind == TXN_GET_M) getm_errors_sent++;
    if (txn.error) response.opcode = RESP_DATA_S;
    else if (txn.upgrade) begin
      response.opcode = RESP_UPGRADE;
      response.two_beats = 1'b0;
      upgrades_sent++;
    end else if (txn.kind == TXN_GET_M) response.opcode = RESP_DATA_M;
    else if (entry.owned) response.opcode = RESP_DATA_E;
    else response.opcode = RESP_DATA_S;
    response.data = txn.error ? '0 : read_line(txn.line);
    responses[int'(txn.requester)].push_back(response);
    transactions[number].granted = 1'b1;
    gets_served++;
  endfunction

  // Put the first response that may go now at the head of a hart's queue
  function automatic void hold_acknowledgements(input int hart);
    int acknowledgements;
    response_t chosen;
    acknowledgements = 0;
    foreach (responses[hart][i])
    acknowledgements += responses[hart][i].opcode inside {RESP_PUT_ACK, RESP_UNCACHED_ACK};
    if (acknowledgements == 0) begin
      batch_open[hart] = 1'b0;
      batch_wait[hart] = 0;
    end else if (!batch_open[hart]) begin
      batch_wait[hart]++;
      batch_open[hart] = acknowledgements >= resp_batch || batch_wait[hart] >= 64;
    end
    held_first[hart] = 1'b0;
    if (batch_open[hart]) return;
    foreach (responses[hart][i]) begin
      if (responses[hart][i].opcode inside {RESP_PUT_ACK, RESP_UNCACHED_ACK}) continue;
      chosen = responses[hart][i];
      responses[hart].delete(i);
      responses[hart].push_front(chosen);
      return;
    end
    held_first[hart] = 1'b1;
  endfunction

  // Serve one queued request; returns 1 when it was taken
  function automatic bit serve_request(input int hart, input request_t request);
    line_t line;
    hart_line_t slot;
    response_t response;
    dir_entry_t entry;
    line_data_t contents;
    int number;
    line = request.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    slot = key(hart, line);
    response = '0;
    response.id = request.id;
    response.line = line;

    case (request.opcode)
      REQ_GET_S, REQ_GET_M: begin
        if (line_txn.exists(line)) return 1'b0;
        if (get_hold_until.exists(line) && get_hold_until[line] > cycle) return 1'b0;
        number = start_transaction(
            request.opcode == REQ_GET_M ? TXN_GET_M : TXN_GET_S,
            hart,
            request.id,
            line,
            in_error_region(
                request.addr
            ),
            request.held
        );
        if (transactions[number].waiting == 0) finish_snooping(number);
      end

      REQ_PUT_M: begin
        if (line_txn.exists(line)) return 1'b0;
        entry = lookup(line);
        if (entry.owned && int'(entry.owner) == hart) begin
          memory[line] = request.data;
          log_owner_write(hart, line);
          entry.owned = 1'b0;
          directory[line] = entry;
          puts_served++;
        end else if (put_permitted.exists(slot)) begin
          put_permitted.delete(slot);
          stale_puts++;
        end else begin
          violation(hart, $sformatf("PutM for line %h from a hart that is not the owner", line));
        end
        // An injected error leaves memory written, so the final memory check still holds
        response.opcode = RESP_PUT_ACK;
        response.error  = chance(put_error_percent);
        if (response.error) put_errors_sent++;
        responses[hart].push_back(response);
      end

      REQ_UNCACHED_READ: begin
        if (region_class(request.addr) == PMA_IO) device_access(hart, request);
        contents = read_line(line);
        response.opcode = RESP_UNCACHED_DATA;
        response.error = in_error_region(request.addr);
        response.data[BEAT_WIDTH-1:0] = request.addr[BeatSelectBit] ?
            contents[LineBits-1:BEAT_WIDTH] : contents[BEAT_WIDTH-1:0];
        responses[hart].push_back(response);
        uncached_served++;
      end

      REQ_UNCACHED_WRITE: begin
        if (region_class(request.addr) == PMA_IO) device_access(hart, request);
        response.opcode = RESP_UNCACHED_ACK;
        response.error  = in_error_region(request.addr);
        if (response.error) uncached_write_errors_sent++;
        if (!response.error) begin
          contents = read_line(line);
          for (int b = 0; b < BEAT_BYTES; b++) begin
            if (request.mask[b]) begin
              contents[(int'(request.addr[BeatSelectBit])*BEAT_BYTES+b)*8+:8] =
                  request.data[b*8+:8];
            end
          end
          memory[line] = contents;
        end
        responses[hart].push_back(response);
        uncached_served++;
      end

      default: ;
    endcase
    return 1'b1;
  endfunction

  // Check a request at acceptance and queue it
  function automatic void accept_request(input int hart, input request_t request);
    line_t line;
    hart_line_t slot;
    line = request.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    slot = key(hart, line);
    request.due = cycle + due_delay();

    case (request.opcode)
      REQ_GET_S, REQ_GET_M: begin
        if (int'(request.id) >= GetIds) violation(hart, $sformatf("Get with id %0d", request.id));
        if (request.addr[LINE_OFFSET_WIDTH-1:0] != '0)
          violation(hart, "Get address not line-aligned");
        if (put_open.exists(slot))
          violation(hart, $sformatf("Get for line %h while its PutM is pending", line));
        if (get_open.exists(slot)) violation(hart, $sformatf("second Get for line %h", line));
        if (region_class(request.addr) != PMA_MEMORY)
          violation(hart, $sformatf("Get for line %h outside cacheable memory", line));
        get_open[slot] = 1;
        if (put_permitted.exists(slot)) put_permitted.delete(slot);
        if (writeback_answers.exists(slot)) writeback_answers.delete(slot);
      end
      REQ_PUT_M: begin
        if (request.id < COH_ID_WRITEBACK_BASE || request.id >= COH_ID_UNCACHED)
          violation(hart, $sformatf("PutM with id %0d", request.id));
        if (request.addr[LINE_OFFSET_WIDTH-1:0] != '0)
          violation(hart, "PutM address not line-aligned");
        if (put_open.exists(slot)) violation(hart, $sformatf("second PutM for line %h", line));
        if (region_class(request.addr) != PMA_MEMORY)
          violation(hart, $sformatf("PutM for line %h outside cacheable memory", line));
        put_open[slot] = int'(request.id);
        writeback_answers[slot] = 1'b1;
      end
      REQ_UNCACHED_READ, REQ_UNCACHED_WRITE: begin
        if (request.id != COH_ID_UNCACHED)
          violation(hart, $sformatf("uncached access with id %0d", request.id));
        if (!(region_class(request.addr) inside {PMA_NONCACHEABLE, PMA_IO}))
          violation(hart, $sformatf("uncached access to %h outside uncached regions", request.addr
                    ));
        if (!uncached_mask_ok(request))
          violation(hart, $sformatf(
                    "uncached access to %h with byte mask %h", request.addr, request.mask));
      end
      default: violation(hart, $sformatf("unknown request opcode %0d", request.opcode));
    endcase

    if (ids_in_use[hart][request.id])
      violation(hart, $sformatf("request id %0d already in use", request.id));
    ids_in_use[hart][request.id] = 1'b1;
    pending[hart].push_back(request);
  endfunction

  // Take the request channel transfer of one hart
  function automatic void take_request(input int hart);
    request_t request;
    request = '0;
    request.opcode = creq_opcode[hart];
    request.id = creq_id[hart];
    request.addr = creq_addr[hart];
    request.mask = creq_mask[hart];
    request.held = creq_opcode[hart] == REQ_GET_M && int'(creq_id[hart]) < GetIds &&
        upgrade_held[hart][int'(creq_id[hart])];

    if (put_half[hart]) begin
      if (creq_opcode[hart] != REQ_PUT_M || !creq_beat[hart] || creq_id[hart] != put_first[hart].id ||
          creq_addr[hart] != put_first[hart].addr) begin
        violation(hart, "PutM beat 1 missing or changed");
        put_half[hart] = 1'b0;
        return;
      end
      request = put_first[hart];
      request.data[LineBits-1:BEAT_WIDTH] = creq_data[hart];
      put_half[hart] = 1'b0;
      accept_request(hart, request);
      return;
    end

    if (creq_opcode[hart] == REQ_PUT_M) begin
      if (creq_beat[hart]) begin
        violation(hart, "PutM beat 1 without beat 0");
        return;
      end
      request.data[BEAT_WIDTH-1:0] = creq_data[hart];
      put_first[hart] = request;
      put_half[hart] = 1'b1;
      return;
    end

    request.data[BEAT_WIDTH-1:0] = creq_data[hart];
    accept_request(hart, request);
  endfunction

  // Take the snoop response channel transfer of one hart
  function automatic void take_snoop_response(input int hart);
    snoop_t head;
    line_t line;
    int id;
    line = srsp_addr[hart][PA_WIDTH-1:LINE_OFFSET_WIDTH];

    if (srsp_half[hart] && (srsp_opcode[hart] != SRESP_ACK_DATA || !srsp_beat[hart])) begin
      violation(hart, "snoop response beat 1 missing");
      srsp_half[hart] = 1'b0;
    end

    case (srsp_opcode[hart])
      SRESP_GRANT_ACK: begin
        id = int'(srsp_id[hart]);
        if (srsp_beat[hart]) violation(hart, "grant acknowledgement sent as beat 1");
        if (id >= GetIds || !ack_pending[hart][id]) begin
          violation(hart, $sformatf("grant acknowledgement for id %0d with no grant", id));
          return;
        end
        ack_pending[hart][id] = 1'b0;
        ids_in_use[hart][id]  = 1'b0;
        grants_acknowledged++;
        if (ack_age[hart][id] > ack_wait_peak) ack_wait_peak = ack_age[hart][id];
        get_open.delete(key(hart, ack_line[hart][id]));
        if (transactions.exists(ack_txn[hart][id])) release_line(ack_txn[hart][id]);
      end

      SRESP_ACK, SRESP_ACK_DATA: begin
        if (snooped[hart].size() == 0) begin
          violation(hart, "snoop response with no snoop outstanding");
          return;
        end
        head = snooped[hart][0];
        if (!srsp_half[hart]) begin
          if (head.line != line)
            violation(hart, $sformatf(
                      "snoop response for line %h, oldest snoop is for %h", line, head.line));
          if (srsp_beat[hart]) violation(hart, "snoop response starts with beat 1");
          check_dirtiness(hart, head, srsp_opcode[hart] == SRESP_ACK_DATA);
        end
        if (srsp_opcode[hart] == SRESP_ACK_DATA) begin
          if (!srsp_half[hart]) begin
            if (!head.owner && !writeback_answers.exists(key(hart, line)))
              violation(hart, $sformatf(
                        "snoop response with data for line %h held without ownership", line));
            srsp_first[hart] = srsp_data[hart];
            srsp_half[hart]  = 1'b1;
            return;
          end
          srsp_half[hart] = 1'b0;

          // Keep data only from the owner, because a writeback entry answers every snoop with data
          if (head.owner) begin
            memory[head.line] = {srsp_data[hart], srsp_first[hart]};
            log_owner_write(hart, head.line);
            put_permitted[key(hart, head.line)] = 1'b1;
            writeback_answers[key(hart, head.line)] = 1'b1;
          end
        end
        void'(snooped[hart].pop_front());
        if (head.opcode == SNOOP_INVALIDATE) granted_state.delete(key(hart, head.line));
        else if (granted_state.exists(key(hart, head.line)))
          granted_state[key(hart, head.line)] = GRANTED_S;
        if (transactions.exists(head.txn)) begin
          transactions[head.txn].waiting--;
          if (transactions[head.txn].waiting == 0) finish_snooping(head.txn);
        end
      end

      default: violation(hart, $sformatf("unknown snoop response opcode %0d", srsp_opcode[hart]));
    endcase
  endfunction

  // Answer with data exactly when the line is dirty: held in M, or in a writeback entry. A line
  // granted in E counts as dirty once a store or atomic may have written it.
  function automatic void check_dirtiness(input int hart, input snoop_t head, input bit with_data);
    hart_line_t slot;
    bit in_writeback;
    slot = key(hart, head.line);
    if (!dirty_check[hart] || !head.owner || !granted_state.exists(slot)) return;
    in_writeback = writeback_answers.exists(slot);
    case (granted_state[slot])
      GRANTED_M: begin
        dirty_owner_snoops++;
        if (!with_data)
          violation(hart, $sformatf(
                    "%s of line %h held in M answered without data",
                    head.opcode == SNOOP_INVALIDATE ? "invalidation" : "downgrade",
                    head.line
                    ));
      end
      GRANTED_E: begin
        if (!line_may_be_written[hart] && !in_writeback) begin
          clean_owner_snoops++;
          if (with_data)
            violation(hart, $sformatf(
                      "%s of clean line %h held in E answered with data",
                      head.opcode == SNOOP_INVALIDATE ? "invalidation" : "downgrade",
                      head.line
                      ));
        end
      end
      default: ;
    endcase
  endfunction

  // Complete a response after its last beat
  function automatic void response_sent(input int hart, input response_t response);
    if (response.grant && !response.error) begin
      case (response.opcode)
        RESP_DATA_E: granted_state[key(hart, response.line)] = GRANTED_E;
        RESP_DATA_S: granted_state[key(hart, response.line)] = GRANTED_S;
        default: granted_state[key(hart, response.line)] = GRANTED_M;
      endcase
    end
    if (response.grant) begin
      ack_pending[hart][int'(response.id)] = 1'b1;
      ack_line[hart][int'(response.id)] = response.line;
      ack_txn[hart][int'(response.id)] = response.txn;
      ack_since[hart][int'(response.id)] = cycle;
      ack_age[hart][int'(response.id)] = 0;
    end else begin
      ids_in_use[hart][response.id] = 1'b0;
      if (response.opcode == RESP_PUT_ACK) put_open.delete(key(hart, response.line));
    end
  endfunction

  function automatic bit listed(input int numbers[$], input int number);
    foreach (numbers[i]) if (numbers[i] == number) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit blocked_line(input line_t lines[$], input line_t line);
    foreach (lines[i]) if (lines[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  // Drop everything of one hart in its reset
  function automatic void reset_hart(input int hart);
    int numbers[$];
    snoop_t snoop;
    pending[hart].delete();
    responses[hart].delete();
    put_half[hart] = 1'b0;
    srsp_half[hart] = 1'b0;
    response_second[hart] = 1'b0;
    ids_in_use[hart] = '0;
    ack_pending[hart] = '0;
    snoop_stall[hart] = 0;
    resp_stall[hart] = 0;
    creq_held[hart] = 1'b0;

    // Answer its snoops without data
    while (snoops[hart].size() > 0 || snooped[hart].size() > 0) begin
      if (snooped[hart].size() > 0) snoop = snooped[hart].pop_front();
      else snoop = snoops[hart].pop_front();
      if (transactions.exists(snoop.txn)) begin
        transactions[snoop.txn].waiting--;
        if (transactions[snoop.txn].waiting == 0) numbers.push_back(snoop.txn);
      end
    end

    // Drop or release its own transactions
    foreach (transactions[number]) begin
      if (int'(transactions[number].requester) == hart && transactions[number].kind inside {TXN_GET_S, TXN_GET_M}) begin
        if (transactions[number].waiting > 0) transactions[number].dropped = 1'b1;
        else if (!listed(numbers, number)) numbers.push_back(number);
      end
    end
    foreach (numbers[i]) begin
      if (!transactions.exists(numbers[i])) continue;
      if (int'(transactions[numbers[i]].requester) == hart && transactions[numbers[i]].kind inside {TXN_GET_S, TXN_GET_M})
        release_line(numbers[i]);
      else finish_snooping(numbers[i]);
    end

    // Forget its presence
    foreach (directory[line]) begin
      if (directory[line].owned && int'(directory[line].owner) == hart)
        directory[line].owned = 1'b0;
      directory[line].sharers[hart] = 1'b0;
    end
    foreach (get_open[slot])
    if (int'(slot[HartWidth+LINE_ADDR_WIDTH-1:LINE_ADDR_WIDTH]) == hart) get_open.delete(slot);
    foreach (put_open[slot])
    if (int'(slot[HartWidth+LINE_ADDR_WIDTH-1:LINE_ADDR_WIDTH]) == hart) put_open.delete(slot);
    foreach (put_permitted[slot])
    if (int'(slot[HartWidth+LINE_ADDR_WIDTH-1:LINE_ADDR_WIDTH]) == hart) put_permitted.delete(slot);
    foreach (writeback_answers[slot])
    if (int'(slot[HartWidth+LINE_ADDR_WIDTH-1:LINE_ADDR_WIDTH]) == hart)
      writeback_answers.delete(slot);
    foreach (granted_state[slot])
    if (int'(slot[HartWidth+LINE_ADDR_WIDTH-1:LINE_ADDR_WIDTH]) == hart) granted_state.delete(slot);
  endfunction

  // Queue an agent transaction on one line, started once the line is free
  function automatic void agent_request(input line_t line, input bit write);
    agent_requests.push_back({write, line});
  endfunction

  // Start one transaction of the other agent
  function automatic void agent_step();
    line_t line;
    dir_entry_t entry;
    int number;
    logic [LINE_ADDR_WIDTH:0] asked;
    if (agent_requests.size() > 0) begin
      asked = agent_requests[0];
      line  = asked[LINE_ADDR_WIDTH-1:0];
      if (line_txn.exists(line)) return;
      void'(agent_requests.pop_front());
      number = start_transaction(asked[LINE_ADDR_WIDTH] ? TXN_AGENT_WRITE : TXN_AGENT_READ,
                                 AgentHart, '0, line, 1'b0);
      if (transactions[number].waiting == 0) finish_snooping(number);
      return;
    end
    if (agent_lines <= 0 || !(int'($urandom_range(999, 0)) < agent_per_mille)) return;
    line = agent_base[PA_WIDTH-1:LINE_OFFSET_WIDTH] + line_t'($urandom_range(agent_lines - 1, 0));

    // Aim at a line whose PutM is pending, to meet writeback entries
    if (put_open.size() > 0 && chance(agent_put_percent)) begin
      foreach (put_open[slot]) begin
        line = slot[LINE_ADDR_WIDTH-1:0];
        break;
      end
    end
    if (line_txn.exists(line)) return;
    entry = lookup(line);
    if (agent_target >= 0 && !holds(entry, agent_target)) return;
    number = start_transaction(chance(agent_write_percent) ? TXN_AGENT_WRITE : TXN_AGENT_READ,
                               AgentHart, '0, line, 1'b0);
    if (transactions[number].waiting == 0) finish_snooping(number);
  endfunction

  always @(posedge clk) begin
    request_t request;
    response_t response;
    snoop_t snoop;
    line_t line;
    bit served;
    line_t blocked[$];

    cycle++;

    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      if (rst[hart]) begin
        reset_hart(hart);
        creq_ready[hart]  <= 1'b0;
        cresp_valid[hart] <= 1'b0;
        snp_valid[hart]   <= 1'b0;
        srsp_ready[hart]  <= 1'b0;
        continue;
      end

      // Check request stability
      if (creq_held[hart]) begin
        if (!creq_valid[hart] || creq_opcode[hart] != creq_last[hart].opcode || creq_id[hart] != creq_last[hart].id ||
            creq_addr[hart] != creq_last[hart].addr || creq_beat[hart] != creq_last_beat[hart] ||
            creq_mask[hart] != creq_last[hart].mask ||
            creq_data[hart] != creq_last[hart].data[BEAT_WIDTH-1:0])
          violation(hart, "request changed or dropped while stalled");
      end
      creq_held[hart] = creq_valid[hart] && !creq_ready[hart];
      creq_last[hart].opcode = creq_opcode[hart];
      creq_last[hart].id = creq_id[hart];
      creq_last[hart].addr = creq_addr[hart];
      creq_last[hart].mask = creq_mask[hart];
      creq_last_beat[hart] = creq_beat[hart];
      creq_last[hart].data[BEAT_WIDTH-1:0] = creq_data[hart];

      // Take channel transfers
      if (srsp_valid[hart] && srsp_ready[hart]) take_snoop_response(hart);
      if (creq_valid[hart] && creq_ready[hart]) take_request(hart);

      if (cresp_valid[hart] && cresp_ready[hart]) begin
        response = responses[hart][0];
        if (response.two_beats && !response_second[hart]) begin
          response_second[hart] = 1'b1;
        end else begin
          response_second[hart] = 1'b0;
          void'(responses[hart].pop_front());
          response_sent(hart, response);
        end
      end

      if (snp_valid[hart] && snp_ready[hart]) begin
        snooped[hart].push_back(snoops[hart].pop_front());
      end

      // Check bounded acceptance
      snoop_stall[hart] = (snp_valid[hart] && !snp_ready[hart]) ? snoop_stall[hart] + 1 : 0;
      resp_stall[hart]  = (cresp_valid[hart] && !cresp_ready[hart]) ? resp_stall[hart] + 1 : 0;
      if (snoop_stall[hart] == stall_limit)
        violation(hart, $sformatf("snoop not accepted for %0d cycles", stall_limit));
      if (resp_stall[hart] == stall_limit)
        violation(hart, $sformatf("response not accepted for %0d cycles", stall_limit));

      // Age pending grants
      // A cycle in which the L2 side holds srsp_ready low against an offered snoop response is not
      // counted, because the limit covers only the cycles that the L1 controls.
      for (int id = 0; id < GetIds; id++) begin
        if (ack_pending[hart][id] && cycle != ack_since[hart][id] &&
            !(srsp_valid[hart] && !srsp_ready[hart]) && !srsp_stalled[hart]) begin
          ack_age[hart][id]++;
          if (ack_age[hart][id] == grant_ack_limit)
            violation(hart, $sformatf(
                      "grant for id %0d not acknowledged in %0d cycles", id, grant_ack_limit));
        end
      end

      // Serve the oldest ready request whose line is free
      served = 1'b0;
      blocked.delete();
      for (int index = 0; index < pending[hart].size() && !served; index++) begin
        request = pending[hart][index];
        line = request.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
        if (request.due > cycle) break;
        if (blocked_line(blocked, line)) continue;
        if (serve_request(hart, request)) begin
          pending[hart].delete(index);
          served = 1'b1;
        end else begin
          blocked.push_back(line);
        end
      end
    end

    agent_step();

    // Drive the channels for the next cycle
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      if (rst[hart]) continue;
      creq_ready[hart] <= !creq_closed && !chance(creq_stall_percent);
      srsp_ready[hart] <= 1'b1;

      // Hold PutM and uncached write acknowledgements until a batch of them has gathered or the
      // oldest has waited 64 cycles, then send them back to back. Other responses pass them.
      if (!(cresp_valid[hart] && !cresp_ready[hart])) begin
        if (resp_batch > 0 && !response_second[hart]) hold_acknowledgements(hart);
        if (responses[hart].size() > 0 && !held_first[hart] && !chance(resp_gap_percent)) begin
          response = responses[hart][0];
          cresp_valid[hart] <= 1'b1;
          cresp_opcode[hart] <= response.opcode;
          cresp_id[hart] <= response.id;
          cresp_beat[hart] <= response_second[hart];
          cresp_data[hart] <= response_second[hart] ? response.data[LineBits-1:BEAT_WIDTH] : response.data[BEAT_WIDTH-1:0];
          cresp_error[hart] <= response.error;
        end else begin
          cresp_valid[hart] <= 1'b0;
        end
      end

      if (!(snp_valid[hart] && !snp_ready[hart])) begin
        if (snoops[hart].size() > 0 && !chance(snoop_gap_percent)) begin
          snoop = snoops[hart][0];
          snp_valid[hart]  <= 1'b1;
          snp_opcode[hart] <= snoop.opcode;
          snp_addr[hart]   <= {snoop.line, {LINE_OFFSET_WIDTH{1'b0}}};
        end else begin
          snp_valid[hart] <= 1'b0;
        end
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
