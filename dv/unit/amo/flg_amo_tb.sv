// Atomics directed testbench

module flg_amo_tb;
  import flg_pkg::*;

  localparam int LQ_ENTRIES = 32;
  localparam int SQ_ENTRIES = 24;
  localparam int MSHR_COUNT = 4;
  localparam int L1_WAYS = 4;
  localparam int LqIndexWidth = $clog2(LQ_ENTRIES);
  localparam int SqIndexWidth = $clog2(SQ_ENTRIES);
  localparam int Timeout = 3000;

  logic clk = 1'b0;
  logic rst;

  always #5 clk = ~clk;

  // Block ports
  logic                                                  dispatch_ready;
  logic [      DISPATCH_WIDTH-1:0]                       dispatch_valid;
  logic [      DISPATCH_WIDTH-1:0][      KIND_WIDTH-1:0] dispatch_kind;
  logic [      DISPATCH_WIDTH-1:0][    ROB_ID_WIDTH-1:0] dispatch_rob_id;
  logic [      DISPATCH_WIDTH-1:0][      DEST_WIDTH-1:0] dispatch_dest;
  logic [      DISPATCH_WIDTH-1:0][      SIZE_WIDTH-1:0] dispatch_size;
  logic [      DISPATCH_WIDTH-1:0]                       dispatch_unsigned;
  logic [      DISPATCH_WIDTH-1:0][    AMO_OP_WIDTH-1:0] dispatch_amo_op;
  logic [      DISPATCH_WIDTH-1:0]                       dispatch_aq;
  logic [      DISPATCH_WIDTH-1:0]                       dispatch_rl;
  logic [      DISPATCH_WIDTH-1:0][ FENCE_SET_WIDTH-1:0] dispatch_fence_pred;
  logic [      DISPATCH_WIDTH-1:0][ FENCE_SET_WIDTH-1:0] dispatch_fence_succ;
  logic [      DISPATCH_WIDTH-1:0]                       dispatch_fence_tso;
  logic [      DISPATCH_WIDTH-1:0][            XLEN-1:0] dispatch_pc;
  logic [          LqIndexWidth:0]                       lq_tail;
  logic [$clog2(LQ_ENTRIES+1)-1:0]                       lq_free_count;
  logic [          SqIndexWidth:0]                       sq_tail;
  logic [$clog2(SQ_ENTRIES+1)-1:0]                       sq_free_count;
  logic [          LOAD_PIPES-1:0]                       ld_issue_valid;
  logic [          LOAD_PIPES-1:0]                       ld_issue_ready;
  logic [          LOAD_PIPES-1:0][    LqIndexWidth-1:0] ld_issue_lq_index;
  logic [          LOAD_PIPES-1:0][            XLEN-1:0] ld_issue_base;
  logic [          LOAD_PIPES-1:0][OFFSET_IMM_WIDTH-1:0] ld_issue_offset;
  logic                                                  sta_issue_valid;
  logic                                                  sta_issue_ready;
  logic [        SqIndexWidth-1:0]                       sta_issue_sq_index;
  logic [                XLEN-1:0]                       sta_issue_base;
  logic [    OFFSET_IMM_WIDTH-1:0]                       sta_issue_offset;
  logic                                                  std_issue_valid;
  logic                                                  std_issue_ready;
  logic [        SqIndexWidth-1:0]                       std_issue_sq_index;
  logic [                XLEN-1:0]                       std_issue_data;
  logic [          LOAD_PIPES-1:0]                       wb_valid;
  logic [          LOAD_PIPES-1:0][    LqIndexWidth-1:0] wb_lq_index;
  logic [          LOAD_PIPES-1:0][    ROB_ID_WIDTH-1:0] wb_rob_id;
  logic [          LOAD_PIPES-1:0][      DEST_WIDTH-1:0] wb_dest;
  logic [          LOAD_PIPES-1:0][            XLEN-1:0] wb_data;
  logic [          LOAD_PIPES-1:0]                       wb_exception;
  logic [          LOAD_PIPES-1:0][     CAUSE_WIDTH-1:0] wb_cause;
  logic [          LOAD_PIPES-1:0][            XLEN-1:0] wb_tval;
  logic                                                  st_done_valid;
  logic [        SqIndexWidth-1:0]                       st_done_sq_index;
  logic [        ROB_ID_WIDTH-1:0]                       st_done_rob_id;
  logic                                                  st_done_exception;
  logic [         CAUSE_WIDTH-1:0]                       st_done_cause;
  logic [                XLEN-1:0]                       st_done_tval;
  logic [          LOAD_PIPES-1:0]                       wakeup_valid;
  logic [          LOAD_PIPES-1:0][      DEST_WIDTH-1:0] wakeup_dest;
  logic [          LOAD_PIPES-1:0]                       cancel_valid;
  logic [          LOAD_PIPES-1:0][      DEST_WIDTH-1:0] cancel_dest;
  logic [  COMMIT_COUNT_WIDTH-1:0]                       commit_lq_count;
  logic [  COMMIT_COUNT_WIDTH-1:0]                       commit_sq_count;
  logic [        ROB_ID_WIDTH-1:0]                       oldest_rob_id;
  logic                                                  flush_valid;
  logic [        ROB_ID_WIDTH-1:0]                       flush_rob_id;
  logic [          LqIndexWidth:0]                       flush_lq_tail;
  logic [          SqIndexWidth:0]                       flush_sq_tail;
  logic                                                  flush_req_valid;
  logic [        ROB_ID_WIDTH-1:0]                       flush_req_rob_id;
  logic                                                  flush_req_younger_only;
  logic                                                  nonspec_busy;
  logic [          PRIV_WIDTH-1:0]                       priv;
  logic [     SATP_MODE_WIDTH-1:0]                       satp_mode;
  logic [          ASID_WIDTH-1:0]                       satp_asid;
  logic                                                  status_sum;
  logic                                                  status_mxr;
  logic                                                  status_mprv;
  logic [          PRIV_WIDTH-1:0]                       status_mpp;
  logic                                                  csr_valid;
  logic                                                  csr_write;
  logic [      CSR_ADDR_WIDTH-1:0]                       csr_addr;
  logic [                XLEN-1:0]                       csr_wdata;
  logic                                                  csr_resp_valid;
  logic [                XLEN-1:0]                       csr_resp_rdata;
  logic                                                  csr_resp_error;
  logic                                                  ptw_req_valid;
  logic                                                  ptw_req_ready;
  logic [  DTLB_MISS_ID_WIDTH-1:0]                       ptw_req_id;
  logic [           VPN_WIDTH-1:0]                       ptw_req_vpn;
  logic [          ASID_WIDTH-1:0]                       ptw_req_asid;
  logic                                                  ptw_resp_valid;
  logic [  DTLB_MISS_ID_WIDTH-1:0]                       ptw_resp_id;
  logic [           PPN_WIDTH-1:0]                       ptw_resp_ppn;
  logic [    PAGE_LEVEL_WIDTH-1:0]                       ptw_resp_level;
  logic [     PTE_FLAGS_WIDTH-1:0]                       ptw_resp_flags;
  logic                                                  ptw_resp_page_fault;
  logic                                                  ptw_resp_access_fault;
  logic                                                  sfence_req_valid;
  logic                                                  sfence_req_ready;
  logic                                                  sfence_req_has_vaddr;
  logic [           VPN_WIDTH-1:0]                       sfence_req_vpn;
  logic                                                  sfence_req_has_asid;
  logic [          ASID_WIDTH-1:0]                       sfence_req_asid;
  logic                                                  sfence_done;
  logic                                                  creq_valid;
  logic                                                  creq_ready;
  logic [    REQ_OPCODE_WIDTH-1:0]                       creq_opcode;
  logic [        COH_ID_WIDTH-1:0]                       creq_id;
  logic [            PA_WIDTH-1:0]                       creq_addr;
  logic                                                  creq_beat;
  logic [          BEAT_WIDTH-1:0]                       creq_data;
  logic [          BEAT_BYTES-1:0]                       creq_mask;
  logic                                                  cresp_valid;
  logic                                                  cresp_ready;
  logic [   RESP_OPCODE_WIDTH-1:0]                       cresp_opcode;
  logic [        COH_ID_WIDTH-1:0]                       cresp_id;
  logic                                                  cresp_beat;
  logic [          BEAT_WIDTH-1:0]                       cresp_data;
  logic                                                  cresp_error;
  logic                                                  snp_valid;
  logic                                                  snp_ready;
  logic [  SNOOP_OPCODE_WIDTH-1:0]                       snp_opcode;
  logic [            PA_WIDTH-1:0]                       snp_addr;
  logic                                                  srsp_valid;
  logic                                                  srsp_ready;
  logic [  SRESP_OPCODE_WIDTH-1:0]                       srsp_opcode;
  logic [        COH_ID_WIDTH-1:0]                       srsp_id;
  logic [            PA_WIDTH-1:0]                       srsp_addr;
  logic                                                  srsp_beat;
  logic [          BEAT_WIDTH-1:0]                       srsp_data;
  logic [          LOAD_PIPES-1:0]                       evt_load_issue;
  logic [          LOAD_PIPES-1:0]                       evt_load_complete;
  logic [          LOAD_PIPES-1:0]                       evt_load_replay;
  logic [          LOAD_PIPES-1:0]                       evt_bank_conflict;
  logic [          LOAD_PIPES-1:0]                       evt_way_mispredict;
  logic [          LOAD_PIPES-1:0]                       evt_dtlb_miss;
  logic [          LOAD_PIPES-1:0]                       evt_l1_miss;
  logic [                     2:0]                       evt_data_way_reads;
  logic [ $clog2(MAX_MSHRS+1)-1:0]                       evt_mshr_busy;
  logic                                                  evt_snoop;
  logic                                                  evt_lq_full_search;
  logic [                     1:0]                       evt_store_error;
  logic                                                  evt_sb_full_search;
  logic                                                  evt_lq_mark;
  logic                                                  evt_atomic;
  logic                                                  evt_sc_fail;
  logic                                                  evt_snoop_wait;
  logic                                                  evt_uncached;
  logic [                     1:0]                       evt_split;
  logic [                     1:0]                       evt_mdp_wait;

  flg_lsu #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .MSHR_COUNT(MSHR_COUNT),
      .L1_WAYS   (L1_WAYS)
  ) dut (
      .*
  );

  flg_l2tlb_model l2tlb (.*);

  flg_l2_model #(
      .NUM_HARTS(1),
      .LATENCY  (12)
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

  // Count events and snoop waits
  int cycle = 0;
  int atomics_done = 0;
  int sc_failures = 0;
  int snoop_wait_cycles = 0;
  int marks = 0;
  int longest_snoop = 0;
  int snoop_age = 0;
  int snoops_open = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst) begin
      atomics_done <= atomics_done + int'(evt_atomic);
      sc_failures <= sc_failures + int'(evt_sc_fail);
      snoop_wait_cycles <= snoop_wait_cycles + int'(evt_snoop_wait);
      marks <= marks + int'(evt_lq_mark);
    end
  end

  // Measure each snoop from acceptance to its response; snoops are answered in order
  int snoop_start[$];

  always @(posedge clk) begin
    if (!rst && snp_valid && snp_ready) snoop_start.push_back(cycle);
    if (!rst && srsp_valid && srsp_ready && srsp_opcode != SRESP_GRANT_ACK && !srsp_beat &&
        snoop_start.size() > 0) begin
      if (cycle - snoop_start[0] > longest_snoop) longest_snoop = cycle - snoop_start[0];
      void'(snoop_start.pop_front());
    end
  end

  // Record flush requests with the cycle they appear in
  typedef struct {
    int cycle;
    logic [ROB_ID_WIDTH-1:0] rob_id;
    logic younger_only;
  } flush_request_t;
  flush_request_t flush_requests[$];

  always @(posedge clk) begin
    if (!rst && flush_req_valid)
      flush_requests.push_back('{cycle, flush_req_rob_id, flush_req_younger_only});
  end

  // Results
  int failures = 0;
  int checks = 0;

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] expected);
    checks++;
    if (got !== expected) begin
      failures++;
      $display("FAIL %s: got %h, expected %h", what, got, expected);
    end
  endtask

  // Shadow memory, seeded from the L2 before this hart writes a line
  logic [63:0] shadow[logic [PA_WIDTH-4:0]];

  function automatic logic [63:0] shadow_read(input logic [PA_WIDTH-1:0] addr);
    if (!shadow.exists(addr[PA_WIDTH-1:3]))
      shadow[addr[PA_WIDTH-1:3]] = l2.backdoor_read_word(addr);
    return shadow[addr[PA_WIDTH-1:3]];
  endfunction

  function automatic void shadow_write(input logic [PA_WIDTH-1:0] addr, input logic [63:0] value,
                                       input int bytes);
    logic [63:0] word;
    word = shadow_read(addr);
    for (int b = 0; b < bytes; b++) word[(int'(addr[2:0])+b)*8+:8] = value[b*8+:8];
    shadow[addr[PA_WIDTH-1:3]] = word;
  endfunction

  // Core driver, one operation at a time
  logic [ROB_ID_WIDTH-1:0] rob = '0;
  bit hold_oldest = 1'b0;

  task automatic idle_inputs();
    dispatch_pc = '0;
    `include "flg_tb_idle_inputs.svh"
  endtask

  task automatic step();
    @(negedge clk);
  endtask

  // Dispatch one operation in slot 0 and return its queue positions
  task automatic dispatch(input mem_kind_e kind, input mem_size_e size, input amo_op_e op,
                          output logic [LqIndexWidth:0] lq_pos,
                          output logic [SqIndexWidth:0] sq_pos);
    while (!dispatch_ready) step();
    lq_pos = lq_tail;
    sq_pos = sq_tail;
    if (!hold_oldest) oldest_rob_id = rob;
    dispatch_valid[0] = 1'b1;
    dispatch_kind[0] = kind;
    dispatch_rob_id[0] = rob;
    dispatch_dest[0] = DEST_WIDTH'(rob) + 8'd1;
    dispatch_size[0] = size;
    dispatch_amo_op[0] = op;
    dispatch_aq[0] = kind == KIND_AMO;
    dispatch_rl[0] = kind == KIND_SC;
    step();
    dispatch_valid = '0;
    rob = rob + 1'b1;
  endtask

  // Wait for a writeback of one LQ index on either pipe
  task automatic wait_writeback(input logic [LqIndexWidth-1:0] index, input bit port0_only,
                                output logic [63:0] data, output logic exception,
                                output logic [4:0] cause, output logic [63:0] tval);
    int waited;
    waited = 0;
    forever begin
      @(posedge clk);
      #1;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (wb_valid[p] && wb_lq_index[p] == index) begin
          if (port0_only && p != 0) begin
            failures++;
            $display("FAIL atomic result on writeback port %0d", p);
          end
          data = wb_data[p];
          exception = wb_exception[p];
          cause = wb_cause[p];
          tval = wb_tval[p];
          step();
          return;
        end
      end
      waited++;
      if (waited > Timeout) begin
        failures++;
        $display("FAIL no writeback for LQ index %0d", index);
        $display("DEBUG state %0d cause %0d", dut.u_lq.control_q[index].state,
                 dut.u_lq.control_q[index].wait_for.cause);
        $finish;
      end
    end
  endtask

  task automatic wait_store_done(input logic [SqIndexWidth-1:0] index, output logic exception,
                                 output logic [4:0] cause);
    int waited;
    waited = 0;
    #1;
    forever begin
      if (st_done_valid && st_done_sq_index == index) begin
        exception = st_done_exception;
        cause = st_done_cause;
        return;
      end
      waited++;
      if (waited > Timeout) begin
        failures++;
        $display("FAIL no store completion for SQ index %0d", index);
        $finish;
      end
      @(posedge clk);
      #1;
    end
  endtask

  // Commit in the cycle after the completion has been seen
  task automatic commit(input bit lq, input bit sq);
    step();
    step();
    commit_lq_count = lq ? 2'd1 : 2'd0;
    commit_sq_count = sq ? 2'd1 : 2'd0;
    step();
    commit_lq_count = '0;
    commit_sq_count = '0;
  endtask

  // Take a fault the way a core does: flush the operation and everything younger
  task automatic flush_from(input logic [LqIndexWidth:0] lq_pos,
                            input logic [SqIndexWidth:0] sq_pos);
    step();
    flush_valid   = 1'b1;
    flush_rob_id  = oldest_rob_id;
    flush_lq_tail = lq_pos;
    flush_sq_tail = sq_pos;
    step();
    flush_valid = 1'b0;
  endtask

  // Load or LR through load pipe 0
  task automatic do_load(input mem_kind_e kind, input logic [63:0] addr, input mem_size_e size,
                         output logic [63:0] data, output logic exception,
                         output logic [4:0] cause);
    logic [LqIndexWidth:0] lq_pos;
    logic [SqIndexWidth:0] sq_pos;
    logic [63:0] tval;
    dispatch(kind, size, AMO_SWAP, lq_pos, sq_pos);
    while (!ld_issue_ready[0]) step();
    ld_issue_valid[0] = 1'b1;
    ld_issue_lq_index[0] = lq_pos[LqIndexWidth-1:0];
    ld_issue_base[0] = addr;
    step();
    ld_issue_valid[0] = 1'b0;
    wait_writeback(lq_pos[LqIndexWidth-1:0], kind == KIND_LR, data, exception, cause, tval);
    if (exception) begin
      check("load tval", tval, addr);
      flush_from(lq_pos, sq_pos);
    end else begin
      commit(1'b1, 1'b0);
    end
  endtask

  // Store, SC or AMO through the store-address and store-data ports
  task automatic do_store(input mem_kind_e kind, input logic [63:0] addr, input mem_size_e size,
                          input amo_op_e op, input logic [63:0] value, output logic [63:0] data,
                          output logic exception, output logic [4:0] cause);
    logic [LqIndexWidth:0] lq_pos;
    logic [SqIndexWidth:0] sq_pos;
    logic done_exception;
    logic [4:0] done_cause;
    logic [63:0] tval;
    dispatch(kind, size, op, lq_pos, sq_pos);
    while (!sta_issue_ready || !std_issue_ready) step();
    sta_issue_valid = 1'b1;
    sta_issue_sq_index = sq_pos[SqIndexWidth-1:0];
    sta_issue_base = addr;
    std_issue_valid = 1'b1;
    std_issue_sq_index = sq_pos[SqIndexWidth-1:0];
    std_issue_data = value;
    step();
    sta_issue_valid = 1'b0;
    std_issue_valid = 1'b0;
    wait_store_done(sq_pos[SqIndexWidth-1:0], done_exception, done_cause);
    data = '0;
    exception = done_exception;
    cause = done_cause;
    if (kind != KIND_STORE) begin
      wait_writeback(lq_pos[LqIndexWidth-1:0], 1'b1, data, exception, cause, tval);
      // A fault found at completion comes again with the result. An error response to the
      // atomic's own request is found only when it runs, so it appears in the result alone.
      if (done_exception) begin
        check("atomic fault agrees with completion", {exception, cause}, {done_exception, done_cause
              });
      end
      if (exception) check("atomic tval", tval, addr);
    end
    if (exception) flush_from(lq_pos, sq_pos);
    else commit(kind != KIND_STORE, 1'b1);
  endtask

  // Reference AMO
  function automatic logic [63:0] amo_reference(input amo_op_e op, input bit word,
                                                input logic [63:0] a, input logic [63:0] b);
    logic signed [63:0] sa;
    logic signed [63:0] sb;
    logic [63:0] ua;
    logic [63:0] ub;
    sa = word ? 64'($signed(a[31:0])) : a;
    sb = word ? 64'($signed(b[31:0])) : b;
    ua = word ? {32'd0, a[31:0]} : a;
    ub = word ? {32'd0, b[31:0]} : b;
    case (op)
      AMO_SWAP: return b;
      AMO_ADD:  return a + b;
      AMO_XOR:  return a ^ b;
      AMO_AND:  return a & b;
      AMO_OR:   return a | b;
      AMO_MIN:  return sa < sb ? a : b;
      AMO_MAX:  return sa > sb ? a : b;
      AMO_MINU: return ua < ub ? a : b;
      default:  return ua > ub ? a : b;
    endcase
  endfunction

  function automatic logic [63:0] extend(input logic [63:0] value, input mem_size_e size);
    return size == SIZE_WORD ? 64'($signed(value[31:0])) : value;
  endfunction

  // Checked operations
  task automatic load_check(input logic [63:0] addr, input mem_size_e size);
    logic [63:0] data;
    logic exception;
    logic [4:0] cause;
    logic [63:0] expected;
    do_load(KIND_LOAD, addr, size, data, exception, cause);
    expected = shadow_read(addr) >> (8 * int'(addr[2:0]));
    check($sformatf("load %h", addr), {exception, data}, {1'b0, extend(expected, size)});
  endtask

  task automatic amo_check(input logic [63:0] addr, input mem_size_e size, input amo_op_e op,
                           input logic [63:0] value);
    logic [63:0] data;
    logic exception;
    logic [4:0] cause;
    logic [63:0] old;
    old = shadow_read(addr) >> (8 * int'(addr[2:0]));
    do_store(KIND_AMO, addr, size, op, value, data, exception, cause);
    check($sformatf("amo %s %h old value", op.name(), addr), {exception, data}, {
          1'b0, extend(old, size)});
    shadow_write(addr, amo_reference(op, size == SIZE_WORD, old, value), size == SIZE_WORD ? 4 : 8);
  endtask

  task automatic lr_check(input logic [63:0] addr, input mem_size_e size);
    logic [63:0] data;
    logic exception;
    logic [4:0] cause;
    do_load(KIND_LR, addr, size, data, exception, cause);
    check($sformatf("lr %h", addr), {exception, data}, {
          1'b0, extend(shadow_read(addr) >> (8 * int'(addr[2:0])), size)});
  endtask

  task automatic sc_check(input logic [63:0] addr, input mem_size_e size, input logic [63:0] value,
                          input bit succeed);
    logic [63:0] data;
    logic exception;
    logic [4:0] cause;
    do_store(KIND_SC, addr, size, AMO_SWAP, value, data, exception, cause);
    check($sformatf("sc %h", addr), {exception, data}, {1'b0, succeed ? 64'd0 : SC_FAIL_CODE});
    if (data == 64'd0 && !exception) shadow_write(addr, value, size == SIZE_WORD ? 4 : 8);
  endtask

  task automatic store(input logic [63:0] addr, input logic [63:0] value);
    logic [63:0] data;
    logic exception;
    logic [4:0] cause;
    do_store(KIND_STORE, addr, SIZE_DOUBLE, AMO_SWAP, value, data, exception, cause);
    shadow_write(addr, value, 8);
  endtask

  task automatic fault_check(input mem_kind_e kind, input logic [63:0] addr, input mem_size_e size,
                             input logic [4:0] expected);
    logic [63:0] data;
    logic exception;
    logic [4:0] cause;
    if (kind == KIND_LR) do_load(kind, addr, size, data, exception, cause);
    else do_store(kind, addr, size, AMO_ADD, 64'd5, data, exception, cause);
    check($sformatf("%s fault at %h", kind.name(), addr), {exception, cause}, {1'b1, expected});
  endtask

  task automatic write_lockout(input logic [7:0] cycles);
    step();
    csr_valid = 1'b1;
    csr_write = 1'b1;
    csr_addr  = CSR_LSU_CTRL;
    csr_wdata = {46'd0, 1'b1, 1'b1, 8'd16, cycles};
    step();
    csr_valid = 1'b0;
    csr_write = 1'b0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) step();
  endtask

  // A younger load of an AMO's or SC's address waits for it, then reads the L1, never the
  // operand. The atomic is held back (the core shows an older ROB id as oldest) until the load
  // has had its chance.
  task automatic amo_then_load(input mem_kind_e kind, input logic [63:0] addr,
                               input logic [63:0] value);
    logic [LqIndexWidth:0] amo_lq;
    logic [SqIndexWidth:0] amo_sq;
    logic [LqIndexWidth:0] load_lq;
    logic [SqIndexWidth:0] load_sq;
    logic [ROB_ID_WIDTH-1:0] amo_rob;
    logic [63:0] old;
    logic [63:0] data;
    logic exception;
    logic [4:0] cause;
    logic [63:0] tval;
    logic done_exception;
    logic [4:0] done_cause;
    bit early;
    old = shadow_read(addr);
    amo_rob = rob;
    hold_oldest = 1'b1;
    oldest_rob_id = amo_rob - 1'b1;
    dispatch(kind, SIZE_DOUBLE, AMO_ADD, amo_lq, amo_sq);
    dispatch(KIND_LOAD, SIZE_DOUBLE, AMO_SWAP, load_lq, load_sq);
    while (!sta_issue_ready || !std_issue_ready) step();
    sta_issue_valid = 1'b1;
    sta_issue_sq_index = amo_sq[SqIndexWidth-1:0];
    sta_issue_base = addr;
    std_issue_valid = 1'b1;
    std_issue_sq_index = amo_sq[SqIndexWidth-1:0];
    std_issue_data = value;
    step();
    sta_issue_valid = 1'b0;
    std_issue_valid = 1'b0;
    wait_store_done(amo_sq[SqIndexWidth-1:0], done_exception, done_cause);
    step();
    while (!ld_issue_ready[1]) step();
    ld_issue_valid[1] = 1'b1;
    ld_issue_lq_index[1] = load_lq[LqIndexWidth-1:0];
    ld_issue_base[1] = addr;
    step();
    ld_issue_valid[1] = 1'b0;
    early = 1'b0;
    repeat (40) begin
      @(posedge clk);
      #1;
      for (int p = 0; p < LOAD_PIPES; p++)
      if (wb_valid[p] && wb_lq_index[p] == load_lq[LqIndexWidth-1:0]) early = 1'b1;
    end
    check("younger load waits for the amo", 64'(early), 64'd0);
    step();
    oldest_rob_id = amo_rob;
    wait_writeback(amo_lq[LqIndexWidth-1:0], 1'b1, data, exception, cause, tval);
    if (kind == KIND_SC) begin
      check("failing sc ahead of a younger load", {exception, data}, {1'b0, SC_FAIL_CODE});
    end else begin
      check("amo ahead of a younger load", {exception, data}, {1'b0, old});
      shadow_write(addr, old + value, 8);
    end
    commit(1'b1, 1'b1);
    oldest_rob_id = amo_rob + 1'b1;
    hold_oldest   = 1'b0;
    wait_writeback(load_lq[LqIndexWidth-1:0], 1'b0, data, exception, cause, tval);
    check("younger load sees the amo", {exception, data}, {1'b0, shadow_read(addr)});
    commit(1'b1, 1'b0);
  endtask

  // A younger load of X completes, X is invalidated and written by the other agent, then an
  // older load of X, a fence or an acquire AMO of another line completes. The younger load must be named for re-execution
  // no later than that completion, and returns the new value when run again.
  typedef enum int {
    EXPOSER_LOAD,
    EXPOSER_FENCE,
    EXPOSER_AMO
  } exposer_e;

  task automatic read_read(input exposer_e kind, input logic [63:0] addr);
    logic [LqIndexWidth:0] older_lq;
    logic [SqIndexWidth:0] older_sq;
    logic [LqIndexWidth:0] young_lq;
    logic [SqIndexWidth:0] young_sq;
    logic [ROB_ID_WIDTH-1:0] older_rob;
    logic [ROB_ID_WIDTH-1:0] young_rob;
    logic [63:0] data;
    logic exception;
    logic [4:0] cause;
    logic [63:0] tval;
    logic done_exception;
    logic [4:0] done_cause;
    int marks_before;
    int exposer_cycle;
    bit named;

    // Bring the line in, then dispatch the older operation and the younger load
    load_check(addr, SIZE_DOUBLE);
    older_rob = rob;
    hold_oldest = 1'b1;
    oldest_rob_id = older_rob - 1'b1;
    if (kind == EXPOSER_LOAD) dispatch(KIND_LOAD, SIZE_DOUBLE, AMO_SWAP, older_lq, older_sq);
    else if (kind == EXPOSER_FENCE) begin
      dispatch_fence_pred[0] = 4'b0010;
      dispatch_fence_succ[0] = 4'b0010;
      dispatch(KIND_FENCE, SIZE_DOUBLE, AMO_SWAP, older_lq, older_sq);
      dispatch_fence_pred[0] = '0;
      dispatch_fence_succ[0] = '0;
    end else dispatch(KIND_AMO, SIZE_DOUBLE, AMO_OR, older_lq, older_sq);
    young_rob = rob;
    dispatch(KIND_LOAD, SIZE_DOUBLE, AMO_SWAP, young_lq, young_sq);
    while (!ld_issue_ready[1]) step();
    ld_issue_valid[1] = 1'b1;
    ld_issue_lq_index[1] = young_lq[LqIndexWidth-1:0];
    ld_issue_base[1] = addr;
    step();
    ld_issue_valid[1] = 1'b0;
    wait_writeback(young_lq[LqIndexWidth-1:0], 1'b0, data, exception, cause, tval);
    check("younger load before the store", data, shadow_read(addr));

    // The other agent stores to the line
    marks_before = marks;
    l2.agent_request(PA_WIDTH'(addr) >> LINE_OFFSET_WIDTH, 1'b1);
    wait_cycles(60);
    check("invalidation marked the younger load", 64'(marks > marks_before), 64'd1);
    shadow.delete(addr >> 3);
    flush_requests.delete();

    // Complete the older operation
    oldest_rob_id = older_rob;
    if (kind == EXPOSER_LOAD) begin
      while (!ld_issue_ready[0]) step();
      ld_issue_valid[0] = 1'b1;
      ld_issue_lq_index[0] = older_lq[LqIndexWidth-1:0];
      ld_issue_base[0] = addr;
      step();
      ld_issue_valid[0] = 1'b0;
      wait_writeback(older_lq[LqIndexWidth-1:0], 1'b0, data, exception, cause, tval);
      exposer_cycle = cycle;
      check("older load reads the new value", data, shadow_read(addr));
    end else if (kind == EXPOSER_FENCE) begin
      wait_store_done(older_sq[SqIndexWidth-1:0], done_exception, done_cause);
      exposer_cycle = cycle;
      step();
    end else begin
      while (!sta_issue_ready || !std_issue_ready) step();
      sta_issue_valid = 1'b1;
      sta_issue_sq_index = older_sq[SqIndexWidth-1:0];
      sta_issue_base = addr + 64'h100;
      std_issue_valid = 1'b1;
      std_issue_sq_index = older_sq[SqIndexWidth-1:0];
      std_issue_data = 64'h8000_0000_0000_0000;
      step();
      sta_issue_valid = 1'b0;
      std_issue_valid = 1'b0;
      wait_store_done(older_sq[SqIndexWidth-1:0], done_exception, done_cause);
      wait_writeback(older_lq[LqIndexWidth-1:0], 1'b1, data, exception, cause, tval);
      exposer_cycle = cycle;
      check("acquire amo old value", data, shadow_read(addr + 64'h100));
      shadow_write(addr + 64'h100, data | 64'h8000_0000_0000_0000, 8);
    end

    // The younger load is named no later than the completion
    step();
    named = 1'b0;
    foreach (flush_requests[i]) begin
      if (flush_requests[i].rob_id == young_rob && !flush_requests[i].younger_only &&
          flush_requests[i].cycle <= exposer_cycle)
        named = 1'b1;
    end
    check($sformatf("%s names the marked younger load", kind.name()), 64'(named), 64'd1);
    if (!named) begin
      $display("DEBUG exposer cycle %0d young rob %0d marked %b state %0d", exposer_cycle,
               young_rob, dut.u_lq.control_q[young_lq[LqIndexWidth-1:0]].marked,
               dut.u_lq.control_q[young_lq[LqIndexWidth-1:0]].state);
      foreach (flush_requests[i])
      $display(
          "DEBUG flush request cycle %0d rob %0d", flush_requests[i].cycle, flush_requests[i].rob_id
      );
    end

    // Commit the older operation, flush the younger load and run it again
    if (kind == EXPOSER_LOAD) commit(1'b1, 1'b0);
    else if (kind == EXPOSER_FENCE) commit(1'b0, 1'b1);
    else commit(1'b1, 1'b1);
    oldest_rob_id = young_rob;
    flush_from(young_lq, young_sq);
    hold_oldest = 1'b0;
    rob = young_rob;
    load_check(addr, SIZE_DOUBLE);
  endtask

  localparam logic [63:0] Base = 64'h0000_0000_0040_0000;

  initial begin
    int seed;
    int snoop_mark;
    int atomics_mark;
    logic [63:0] value;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    idle_inputs();
    priv          = PRIV_M;
    satp_mode     = SATP_MODE_BARE;
    satp_asid     = '0;
    status_sum    = 1'b0;
    status_mxr    = 1'b0;
    status_mprv   = 1'b0;
    status_mpp    = PRIV_M;
    oldest_rob_id = '0;
    rst           = 1'b1;
    repeat (5) step();
    rst = 1'b0;
    step();

    // Every AMO on words and doublewords, first on a missing line, then on a held one
    $display("phase amo operations");
    for (int round = 0; round < 3; round++) begin
      for (int code = 0; code <= int'(AMO_MAXU); code++) begin
        for (int size = 0; size < 2; size++) begin
          logic [63:0] addr;
          addr  = Base + 64'(round * 4096 + code * 64 + size * 16 + (round == 2 ? 4 : 0));
          value = {$urandom(), $urandom()};
          if (round == 1) value[31] = ~value[31];
          amo_check(size == 0 ? addr & ~64'd7 : addr, size == 0 ? SIZE_DOUBLE : SIZE_WORD,
                    amo_op_e'(code), value);
          amo_check(size == 0 ? addr & ~64'd7 : addr, size == 0 ? SIZE_DOUBLE : SIZE_WORD,
                    amo_op_e'(code), {$urandom(), $urandom()});
          load_check(size == 0 ? addr & ~64'd7 : addr, size == 0 ? SIZE_DOUBLE : SIZE_WORD);
        end
      end
    end

    // LR and SC pairs, and SCs without a reservation
    $display("phase lr and sc");
    lr_check(Base + 64'h10000, SIZE_DOUBLE);
    sc_check(Base + 64'h10000, SIZE_DOUBLE, 64'h1111_2222_3333_4444, 1'b1);
    load_check(Base + 64'h10000, SIZE_DOUBLE);
    sc_check(Base + 64'h10000, SIZE_DOUBLE, 64'h5555, 1'b0);
    lr_check(Base + 64'h10104, SIZE_WORD);
    store(Base + 64'h20000, 64'h77);
    sc_check(Base + 64'h10104, SIZE_WORD, 64'hdead_beef, 1'b1);
    load_check(Base + 64'h10100, SIZE_DOUBLE);
    lr_check(Base + 64'h10200, SIZE_DOUBLE);
    sc_check(Base + 64'h10208, SIZE_DOUBLE, 64'h99, 1'b1);
    lr_check(Base + 64'h10300, SIZE_DOUBLE);
    sc_check(Base + 64'h10340, SIZE_DOUBLE, 64'h98, 1'b0);
    lr_check(Base + 64'h30000, SIZE_DOUBLE);
    lr_check(Base + 64'h31000, SIZE_DOUBLE);
    sc_check(Base + 64'h30000, SIZE_DOUBLE, 64'h97, 1'b0);
    load_check(Base + 64'h30000, SIZE_DOUBLE);

    // A younger load of the same doubleword never takes the AMO operand
    $display("phase younger load");
    amo_then_load(KIND_AMO, Base + 64'h18000, 64'h0000_0100_0000_0001);
    load_check(Base + 64'h18040, SIZE_DOUBLE);
    amo_then_load(KIND_AMO, Base + 64'h18040, 64'h0000_0000_0000_0003);
    amo_then_load(KIND_SC, Base + 64'h18080, 64'h0000_0000_dead_0003);
    load_check(Base + 64'h180c0, SIZE_DOUBLE);
    amo_then_load(KIND_SC, Base + 64'h180c0, 64'h0000_0000_dead_0004);

    // Faults of atomics
    $display("phase faults");
    fault_check(KIND_LR, Base + 64'h2, SIZE_WORD, CAUSE_LOAD_MISALIGNED);
    fault_check(KIND_AMO, Base + 64'h4, SIZE_DOUBLE, CAUSE_STORE_MISALIGNED);
    fault_check(KIND_SC, Base + 64'h1, SIZE_WORD, CAUSE_STORE_MISALIGNED);
    fault_check(KIND_LR, 64'h1000_0000, SIZE_DOUBLE, CAUSE_LOAD_ACCESS);
    fault_check(KIND_AMO, 64'h2000_0040, SIZE_WORD, CAUSE_STORE_ACCESS);
    fault_check(KIND_AMO, 64'h3800_0000, SIZE_WORD, CAUSE_STORE_ACCESS);
    l2.error_base  = PA_WIDTH'(Base + 64'h80000);
    l2.error_limit = PA_WIDTH'(Base + 64'h81000);
    fault_check(KIND_AMO, Base + 64'h80000, SIZE_DOUBLE, CAUSE_STORE_ACCESS);
    fault_check(KIND_LR, Base + 64'h80040, SIZE_DOUBLE, CAUSE_LOAD_ACCESS);
    lr_check(Base + 64'h10000, SIZE_DOUBLE);
    sc_check(Base + 64'h10000, SIZE_DOUBLE, 64'h4242, 1'b1);

    // A snoop to the reserved line waits for the window, so the SC succeeds
    $display("phase lock-out window");
    atomics_mark = atomics_done;
    lr_check(Base + 64'h40000, SIZE_DOUBLE);
    l2.agent_request(PA_WIDTH'(Base + 64'h40000) >> LINE_OFFSET_WIDTH, 1'b1);
    wait_cycles(20);
    sc_check(Base + 64'h40000, SIZE_DOUBLE, 64'h5151, 1'b1);
    wait_cycles(100);
    check("snoop waited for the window", 64'(snoop_wait_cycles > 0), 64'd1);
    check("snoop answered within the bound", 64'(longest_snoop <= 64 + 8 + 40), 64'd1);
    shadow.delete((Base + 64'h40000) >> 3);

    // Without a window the same snoop clears the reservation and the SC fails
    write_lockout(8'd0);
    snoop_mark = snoop_wait_cycles;
    lr_check(Base + 64'h41000, SIZE_DOUBLE);
    l2.agent_request(PA_WIDTH'(Base + 64'h41000) >> LINE_OFFSET_WIDTH, 1'b1);
    wait_cycles(60);
    sc_check(Base + 64'h41000, SIZE_DOUBLE, 64'h5252, 1'b0);
    check("no snoop wait without a window", 64'(snoop_wait_cycles - snoop_mark), 64'd0);
    shadow.delete((Base + 64'h41000) >> 3);
    write_lockout(8'd64);

    // A hart spinning on LR cannot hold off another hart's store to the line
    $display("phase lr spin");
    lr_check(Base + 64'h42000, SIZE_DOUBLE);
    l2.agent_request(PA_WIDTH'(Base + 64'h42000) >> LINE_OFFSET_WIDTH, 1'b1);
    for (int spin = 0; spin < 12; spin++) begin
      logic [63:0] data;
      logic exception;
      logic [4:0] cause;
      do_load(KIND_LR, Base + 64'h42000, SIZE_DOUBLE, data, exception, cause);
      wait_cycles(8);
    end
    wait_cycles(40);
    check("spinning LR lets the snoop through", 64'(snoop_start.size()), 64'd0);
    check("snoop answered within the bound while spinning", 64'(longest_snoop <= 64 + 24 + 40),
          64'd1);

    // The line now holds the other agent's store, and a new LR and SC pair succeeds on it
    shadow.delete((Base + 64'h42000) >> 3);
    lr_check(Base + 64'h42000, SIZE_DOUBLE);
    sc_check(Base + 64'h42000, SIZE_DOUBLE, 64'h7171, 1'b1);
    load_check(Base + 64'h42000, SIZE_DOUBLE);

    // Coherent read-read order
    $display("phase read-read order");
    read_read(EXPOSER_LOAD, Base + 64'h60000);
    read_read(EXPOSER_FENCE, Base + 64'h61000);
    read_read(EXPOSER_AMO, Base + 64'h62000);

    // Evicting the reserved line after its window clears the reservation
    $display("phase eviction");
    lr_check(Base + 64'h50000, SIZE_DOUBLE);
    wait_cycles(80);
    for (int way = 1; way <= L1_WAYS + 2; way++)
    load_check(Base + 64'h50000 + 64'(way) * 64'h2000, SIZE_DOUBLE);
    sc_check(Base + 64'h50000, SIZE_DOUBLE, 64'h6161, 1'b0);
    load_check(Base + 64'h50000, SIZE_DOUBLE);

    // Reset with a reservation, an open window and an AMO in flight. Reset clears the
    // reservation, and the block accepts an LR and SC pair in the first cycles after it.
    $display("phase reset");
    lr_check(Base + 64'h70000, SIZE_DOUBLE);
    begin
      logic [LqIndexWidth:0] lq_pos;
      logic [SqIndexWidth:0] sq_pos;
      dispatch(KIND_AMO, SIZE_DOUBLE, AMO_ADD, lq_pos, sq_pos);
      sta_issue_valid = 1'b1;
      sta_issue_sq_index = sq_pos[SqIndexWidth-1:0];
      sta_issue_base = Base + 64'h71000;
      std_issue_valid = 1'b1;
      std_issue_sq_index = sq_pos[SqIndexWidth-1:0];
      std_issue_data = 64'd9;
      step();
      sta_issue_valid = 1'b0;
      std_issue_valid = 1'b0;
      wait_cycles(12);
      check("amo in flight at reset", 64'(nonspec_busy), 64'd1);
    end
    rst = 1'b1;
    wait_cycles(3);
    rst = 1'b0;
    rob = '0;
    shadow.delete();
    sc_check(Base + 64'h70000, SIZE_DOUBLE, 64'h8181, 1'b0);
    lr_check(Base + 64'h72000, SIZE_DOUBLE);
    sc_check(Base + 64'h72000, SIZE_DOUBLE, 64'h8282, 1'b1);
    amo_check(Base + 64'h73000, SIZE_WORD, AMO_MAXU, 64'hffff_0000_8000_0001);
    load_check(Base + 64'h72000, SIZE_DOUBLE);
    load_check(Base + 64'h73000, SIZE_DOUBLE);

    // Memory after a writeback of every dirty line
    $display("phase final");
    check("events counted atomics", 64'(atomics_done > atomics_mark), 64'd1);
    check("events counted SC failures", 64'(sc_failures >= 5), 64'd1);
    wait_cycles(50);
    $display("%0d checks, %0d snoop wait cycles, longest snoop %0d cycles", checks,
             snoop_wait_cycles, longest_snoop);
    if (failures == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed (%0d failures)", failures);
    $finish;
  end

  // Stop a hung run
  initial begin
    #20000000;
    $display("FAIL time-out");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
