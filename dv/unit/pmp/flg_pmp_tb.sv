// PMP registers and check testbench

module flg_pmp_tb;
  import flg_pkg::*;

  localparam int Entries = 16;
  localparam int CfgBits = 8;
  localparam int CfgPerReg = 8;
  localparam logic [63:0] AddrMask = (64'd1 << (PA_WIDTH - 2)) - 1;
  localparam int Rounds = 400;
  localparam int ChecksPerRound = 300;

  logic clk = 1'b0;
  logic rst;

  logic csr_valid;
  logic csr_write;
  logic [CSR_ADDR_WIDTH-1:0] csr_addr;
  logic [XLEN-1:0] csr_wdata;
  logic csr_resp_valid;
  logic [XLEN-1:0] csr_resp_rdata;
  logic csr_resp_error;
  logic [CTRL_LOCKOUT_WIDTH-1:0] ctrl_lockout_window;
  logic [CTRL_MDP_CLEAR_WIDTH-1:0] ctrl_mdp_clear_interval;
  logic ctrl_waypred_enable;
  logic ctrl_mdp_enable;
  logic [PRIV_WIDTH-1:0] priv;
  logic status_mprv;
  logic [PRIV_WIDTH-1:0] status_mpp;

  logic [WORD_ADDR_WIDTH-1:0] check_word;
  logic [BYTES_PER_WORD-1:0] check_mask;
  logic check_read;
  logic check_write;
  logic check_allowed;

  flg_pmp_if pmp ();

  flg_lsu_csr u_csr (
      .clk                    (clk),
      .rst                    (rst),
      .csr_valid              (csr_valid),
      .csr_write              (csr_write),
      .csr_addr               (csr_addr),
      .csr_wdata              (csr_wdata),
      .csr_resp_valid         (csr_resp_valid),
      .csr_resp_rdata         (csr_resp_rdata),
      .csr_resp_error         (csr_resp_error),
      .ctrl_lockout_window    (ctrl_lockout_window),
      .ctrl_mdp_clear_interval(ctrl_mdp_clear_interval),
      .ctrl_waypred_enable    (ctrl_waypred_enable),
      .ctrl_mdp_enable        (ctrl_mdp_enable),
      .ctrl_write             (),
      .priv                   (priv),
      .status_mprv            (status_mprv),
      .status_mpp             (status_mpp),
      .pmp                    (pmp)
  );

  flg_pmp u_pmp (
      .rules      (pmp),
      .word       (check_word),
      .byte_mask  (check_mask),
      .needs_read (check_read),
      .needs_write(check_write),
      .allowed    (check_allowed)
  );

  always #5 clk = !clk;

  // Reference state, kept from the privileged specification's rules
  logic [7:0] ref_cfg[Entries];
  logic [63:0] ref_addr[Entries];

  int failures = 0;
  int checks = 0;
  int denied = 0;
  int partial = 0;
  int warl_writes = 0;
  int locked_writes = 0;

  function automatic void fail(input string text);
    failures++;
    if (failures <= 20) $display("FAIL: %s", text);
  endfunction

  function automatic void ref_reset();
    for (int i = 0; i < Entries; i++) begin
      ref_cfg[i]  = '0;
      ref_addr[i] = '0;
    end
  endfunction

  function automatic logic [1:0] mode_of(input int i);
    return ref_cfg[i][4:3];
  endfunction

  function automatic bit locked(input int i);
    return ref_cfg[i][7];
  endfunction

  // WARL: R=0 W=1 keeps W clear, bits 6:5 read as zero, a locked byte keeps its value
  function automatic void ref_write_cfg(input int first, input logic [63:0] value);
    for (int b = 0; b < CfgPerReg; b++) begin
      logic [7:0] byte_value;
      byte_value = value[b*8+:8] & 8'h9F;
      if (!byte_value[0] && byte_value[1]) begin
        byte_value[1] = 1'b0;
        warl_writes++;
      end
      if (locked(first + b)) locked_writes++;
      else ref_cfg[first+b] = byte_value;
    end
  endfunction

  // A locked entry, or a locked TOR entry above, keeps the address register
  function automatic void ref_write_addr(input int i, input logic [63:0] value);
    bit keep;
    keep = locked(i) || (i + 1 < Entries && locked(i + 1) && mode_of(i + 1) == PMP_A_TOR);
    if (keep) locked_writes++;
    else ref_addr[i] = value & AddrMask;
  endfunction

  // Byte range of an entry as [low, high), in 64-bit byte addresses
  function automatic void ref_range(input int i, output logic [63:0] low, output logic [64:0] high);
    logic [63:0] a;
    int ones;
    a = ref_addr[i];
    low = '0;
    high = '0;
    unique case (mode_of(
        i
    ))
      PMP_A_TOR: begin
        low  = (i == 0) ? 64'd0 : ref_addr[i-1] << 2;
        high = {1'b0, a << 2};
      end
      PMP_A_NA4: begin
        low  = a << 2;
        high = {1'b0, low} + 65'd4;
      end
      PMP_A_NAPOT: begin
        ones = 0;
        while (ones < PA_WIDTH - 2 && a[ones]) ones++;
        // A region of 2^(ones+3) bytes, aligned to its size
        low  = (a & ~((64'd1 << ones) - 1)) << 2;
        low  = low & ~((64'd1 << (ones + 3)) - 1);
        high = {1'b0, low} + (65'd1 << (ones + 3));
      end
      default: ;
    endcase
  endfunction

  // The privileged specification's check, byte by byte
  function automatic bit ref_allowed(input logic [63:0] address, input int bytes,
                                     input logic [1:0] effective, input bit reads, input bit writes,
                                     output bit was_partial);
    was_partial = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      logic [63:0] low;
      logic [64:0] high;
      int covered;
      if (mode_of(i) == PMP_A_OFF) continue;
      ref_range(i, low, high);
      covered = 0;
      for (int b = 0; b < bytes; b++) begin
        logic [64:0] at;
        at = {1'b0, address} + 65'(b);
        if (at >= {1'b0, low} && at < high) covered++;
      end
      if (covered == 0) continue;
      if (covered != bytes) begin
        was_partial = 1'b1;
        return 1'b0;
      end
      if (effective == PRIV_M && !locked(i)) return 1'b1;
      return (!reads || ref_cfg[i][0]) && (!writes || ref_cfg[i][1]);
    end
    return effective == PRIV_M;
  endfunction

  // CSR access with the answer checked against the reference
  task automatic csr_access(input logic write, input logic [CSR_ADDR_WIDTH-1:0] addr,
                            input logic [63:0] data, input logic [63:0] expect_old);
    @(negedge clk);
    csr_valid = 1'b1;
    csr_write = write;
    csr_addr  = addr;
    csr_wdata = data;
    @(negedge clk);
    csr_valid = 1'b0;
    csr_write = 1'b0;
    if (!csr_resp_valid || csr_resp_error) fail($sformatf("CSR %h not answered", addr));
    else if (csr_resp_rdata !== expect_old)
      fail($sformatf("CSR %h read %h, expected %h", addr, csr_resp_rdata, expect_old));
  endtask

  function automatic logic [63:0] ref_cfg_reg(input int first);
    logic [63:0] value;
    for (int b = 0; b < CfgPerReg; b++) value[b*8+:8] = ref_cfg[first+b];
    return value;
  endfunction

  task automatic write_cfg(input int reg_index);
    logic [63:0] value;
    int first;
    first = reg_index * CfgPerReg;
    for (int b = 0; b < CfgPerReg; b++) begin
      logic [7:0] byte_value;
      byte_value = 8'($urandom);
      // Lock rarely, so that most rounds can still change the table
      byte_value[7] = ($urandom_range(0, 40) == 0);
      value[b*8+:8] = byte_value;
    end
    csr_access(1'b1, reg_index == 0 ? CSR_PMPCFG0 : CSR_PMPCFG2, value, ref_cfg_reg(first));
    ref_write_cfg(first, value);
  endtask

  // Addresses stay in a small window so that ranges overlap the probes
  function automatic logic [63:0] pick_addr_value(input int i);
    logic [63:0] base;
    int ones;
    base = 64'h0000_0400 + 64'($urandom_range(0, 255));
    unique case ($urandom_range(
        0, 5
    ))
      0: return 64'($urandom) | (64'($urandom) << 32);
      1: return AddrMask;
      2: begin
        ones = $urandom_range(0, 8);
        return (base & ~((64'd1 << (ones + 1)) - 1)) | ((64'd1 << ones) - 1);
      end
      default: return base;
    endcase
  endfunction

  task automatic write_addr(input int i);
    logic [63:0] value;
    value = pick_addr_value(i);
    csr_access(1'b1, CSR_PMPADDR0 + CSR_ADDR_WIDTH'(i), value, ref_addr[i]);
    ref_write_addr(i, value);
  endtask

  task automatic read_back();
    csr_access(1'b0, CSR_PMPCFG0, '0, ref_cfg_reg(0));
    csr_access(1'b0, CSR_PMPCFG2, '0, ref_cfg_reg(CfgPerReg));
    for (int i = 0; i < Entries; i++)
      csr_access(1'b0, CSR_PMPADDR0 + CSR_ADDR_WIDTH'(i), '0, ref_addr[i]);
  endtask

  // Probe one access against the reference
  task automatic probe(input logic [1:0] effective);
    logic [63:0] address;
    int bytes;
    int offset;
    bit reads;
    bit writes;
    bit expect_allowed;
    bit was_partial;
    int i;
    i = $urandom_range(0, Entries - 1);
    address = (ref_addr[i] << 2) + 64'($urandom_range(0, 48)) - 64'd24;
    if ($urandom_range(0, 4) == 0) address = 64'($urandom) & 64'h0000_0000_00FF_FFFF;
    address &= (64'd1 << PA_WIDTH) - 1;
    // Pick a size, then a start that keeps it covered its 8-byte word
    bytes  = 1 << $urandom_range(0, 3);
    offset = int'(address[2:0]);
    if (offset + bytes > 8) bytes = 8 - offset;
    reads = $urandom_range(0, 1);
    writes = !reads || $urandom_range(0, 2) == 0;
    check_word = address[PA_WIDTH-1:3];
    check_mask = 8'(((16'd1 << bytes) - 1) << offset);
    check_read = reads;
    check_write = writes;
    #1;
    expect_allowed = ref_allowed(address, bytes, effective, reads, writes, was_partial);
    checks++;
    if (!expect_allowed) denied++;
    if (was_partial) partial++;
    if (check_allowed !== expect_allowed)
      fail($sformatf(
           "address %h, %0d bytes, privilege %0d, read %0d write %0d: allowed %0d, expected %0d",
           address,
           bytes,
           effective,
           reads,
           writes,
           check_allowed,
           expect_allowed
           ));
  endtask

  task automatic set_privilege(output logic [1:0] effective);
    @(negedge clk);
    priv = PRIV_WIDTH'($urandom_range(0, 2));
    if (priv == 2'd2) priv = PRIV_M;
    status_mprv = $urandom_range(0, 1);
    status_mpp  = $urandom_range(0, 1) ? PRIV_S : ($urandom_range(0, 1) ? PRIV_U : PRIV_M);
    effective   = (priv == PRIV_M && status_mprv) ? status_mpp : priv;
    // The effective privilege is registered
    @(negedge clk);
  endtask

  task automatic do_reset();
    rst = 1'b1;
    repeat (2) @(negedge clk);
    rst = 1'b0;
    ref_reset();
  endtask

  initial begin
    int seed;
    logic [1:0] effective;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst = 1'b1;
    csr_valid = 1'b0;
    csr_write = 1'b0;
    csr_addr = '0;
    csr_wdata = '0;
    priv = PRIV_M;
    status_mprv = 1'b0;
    status_mpp = PRIV_M;
    check_word = '0;
    check_mask = '0;
    check_read = 1'b0;
    check_write = 1'b0;
    do_reset();

    // Reset table: M allowed, S and U denied everywhere
    $display("phase 1: reset table");
    for (int n = 0; n < ChecksPerRound; n++) begin
      set_privilege(effective);
      probe(effective);
    end
    read_back();

    // Random tables, written one register at a time
    $display("phase 2: %0d random tables", Rounds);
    for (int round = 0; round < Rounds; round++) begin
      if (round % 40 == 39) do_reset();
      repeat ($urandom_range(
          1, 4
      )) begin
        if ($urandom_range(0, 2) == 0) write_cfg($urandom_range(0, 1));
        else write_addr($urandom_range(0, Entries - 1));
      end
      // Let the registered ranges follow the write
      @(negedge clk);
      set_privilege(effective);
      for (int n = 0; n < ChecksPerRound / 10; n++) probe(effective);
      if (round % 20 == 0) read_back();
    end

    $display(
        "phase 2: %0d checks, %0d denied, %0d partial matches, %0d WARL writes, %0d locked writes",
        checks, denied, partial, warl_writes, locked_writes);
    if (partial == 0) fail("no partial match was probed");
    if (locked_writes == 0) fail("no write to a locked entry was probed");
    if (warl_writes == 0) fail("no R=0 W=1 write was probed");
    if (failures == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
