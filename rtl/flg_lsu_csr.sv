// LSU control and PMP registers

module flg_lsu_csr
  import flg_pkg::*;
(
    input logic clk,
    input logic rst,

    // CSR port
    input  logic                      csr_valid,
    input  logic                      csr_write,
    input  logic [CSR_ADDR_WIDTH-1:0] csr_addr,
    input  logic [          XLEN-1:0] csr_wdata,
    output logic                      csr_resp_valid,
    output logic [          XLEN-1:0] csr_resp_rdata,
    output logic                      csr_resp_error,

    // Control fields
    output logic [  CTRL_LOCKOUT_WIDTH-1:0] ctrl_lockout_window,
    output logic [CTRL_MDP_CLEAR_WIDTH-1:0] ctrl_mdp_clear_interval,
    output logic                            ctrl_waypred_enable,
    output logic                            ctrl_mdp_enable,

    // Privilege for the PMP check
    input logic [PRIV_WIDTH-1:0] priv,
    input logic                  status_mprv,
    input logic [PRIV_WIDTH-1:0] status_mpp,

    flg_pmp_if.csr pmp
);

  localparam int PmpEntries = 16;
  localparam int PmpIndexWidth = $clog2(PmpEntries);
  localparam int PmpCfgBits = 8;
  localparam int PmpCfgPerReg = XLEN / PmpCfgBits;
  localparam int PmpAddrBits = PA_WIDTH - 2;

  // pmpNcfg fields
  localparam int PmpR = 0;
  localparam int PmpW = 1;
  localparam int PmpAddrModeLsb = 3;
  localparam int PmpL = 7;
  localparam logic [1:0] PmpModeTor = 2'd1;
  localparam logic [PmpCfgBits-1:0] PmpCfgWritable = 8'b1001_1111;

  logic [   PmpEntries-1:0][ PmpCfgBits-1:0] pmp_cfg;
  logic [   PmpEntries-1:0][PmpAddrBits-1:0] pmp_addr;
  logic [   PmpEntries-1:0]                  pmp_cfg_locked;
  logic [   PmpEntries-1:0]                  pmp_addr_locked;

  logic                                      select_cfg0;
  logic                                      select_cfg2;
  logic                                      select_addr;
  logic                                      select_ctrl;
  logic [PmpIndexWidth-1:0]                  addr_index;
  logic                                      write_enable;
  logic [         XLEN-1:0]                  read_data;

  // Decode the address
  always_comb begin
    select_cfg0 = csr_addr == CSR_PMPCFG0;
    select_cfg2 = csr_addr == CSR_PMPCFG2;
    select_addr = csr_addr[CSR_ADDR_WIDTH-1:PmpIndexWidth] ==
        CSR_PMPADDR0[CSR_ADDR_WIDTH-1:PmpIndexWidth];
    select_ctrl = csr_addr == CSR_LSU_CTRL;
    addr_index = csr_addr[PmpIndexWidth-1:0];
    write_enable = csr_valid & csr_write & ~rst;
  end

  // Work out which entries ignore writes. A locked TOR entry also protects
  // the address register below it, because that register is its base.
  always_comb begin
    for (int i = 0; i < PmpEntries; i++) begin
      pmp_cfg_locked[i]  = pmp_cfg[i][PmpL];
      pmp_addr_locked[i] = pmp_cfg[i][PmpL];
      if (i + 1 < PmpEntries) begin
        pmp_addr_locked[i] = pmp_addr_locked[i] |
            (pmp_cfg[i+1][PmpL] && pmp_cfg[i+1][PmpAddrModeLsb+:2] == PmpModeTor);
      end
    end
  end

  // Read the old value
  always_comb begin
    read_data = '0;
    if (select_cfg0) begin
      for (int i = 0; i < PmpCfgPerReg; i++) read_data[i*PmpCfgBits+:PmpCfgBits] = pmp_cfg[i];
    end
    if (select_cfg2) begin
      for (int i = 0; i < PmpCfgPerReg; i++) begin
        read_data[i*PmpCfgBits+:PmpCfgBits] = pmp_cfg[PmpCfgPerReg+i];
      end
    end
    if (select_addr) read_data[PmpAddrBits-1:0] = pmp_addr[addr_index];
    if (select_ctrl) begin
      read_data[CTRL_LOCKOUT_LSB+:CTRL_LOCKOUT_WIDTH] = ctrl_lockout_window;
      read_data[CTRL_MDP_CLEAR_LSB+:CTRL_MDP_CLEAR_WIDTH] = ctrl_mdp_clear_interval;
      read_data[CTRL_WAYPRED_ENABLE_BIT] = ctrl_waypred_enable;
      read_data[CTRL_MDP_ENABLE_BIT] = ctrl_mdp_enable;
    end
  end

  // Answer in the next cycle
  always_ff @(posedge clk) begin
    if (rst) begin
      csr_resp_valid <= 1'b0;
      csr_resp_error <= 1'b0;
    end else begin
      csr_resp_valid <= csr_valid;
      csr_resp_error <= csr_valid & ~(select_cfg0 | select_cfg2 | select_addr | select_ctrl);
    end
  end

  always_ff @(posedge clk) begin
    if (csr_valid) csr_resp_rdata <= read_data;
  end

  // Write the configuration bytes. Reserved bits read as zero, and W is
  // cleared without R because R=0 W=1 is a reserved combination.
  for (genvar i = 0; i < PmpEntries; i++) begin : g_pmp
    logic                  cfg_write;
    logic                  addr_write;
    logic [PmpCfgBits-1:0] cfg_value;

    always_comb begin
      cfg_write = write_enable & ~pmp_cfg_locked[i] &
          ((i < PmpCfgPerReg) ? select_cfg0 : select_cfg2);
      addr_write = write_enable & ~pmp_addr_locked[i] & select_addr &
          (addr_index == PmpIndexWidth'(i));
      cfg_value = csr_wdata[(i%PmpCfgPerReg)*PmpCfgBits+:PmpCfgBits] & PmpCfgWritable;
      cfg_value[PmpW] = cfg_value[PmpW] & cfg_value[PmpR];
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        pmp_cfg[i] <= '0;
      end else if (cfg_write) begin
        pmp_cfg[i] <= cfg_value;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        pmp_addr[i] <= '0;
      end else if (addr_write) begin
        pmp_addr[i] <= csr_wdata[PmpAddrBits-1:0];
      end
    end
  end

  // Derive each entry's range in 4-byte units a cycle after a write, so the
  // pipes' check compares registers only. The core flushes every younger
  // operation after a PMP write, so nothing in flight uses the stale range.
  localparam int UnitWidth = PmpAddrBits;

  logic pmp_written_q;

  always_ff @(posedge clk) begin
    if (rst) pmp_written_q <= 1'b0;
    else pmp_written_q <= write_enable && (select_cfg0 || select_cfg2 || select_addr);
  end

  for (genvar i = 0; i < PmpEntries; i++) begin : g_rule
    logic [UnitWidth-1:0] napot_mask;
    logic [UnitWidth-1:0] napot_base;
    logic [UnitWidth-1:0] range_low;
    logic [  UnitWidth:0] range_high;

    // Set the NAPOT mask over the trailing ones and the zero above them
    assign napot_mask = pmp_addr[i] ^ (pmp_addr[i] + UnitWidth'(1));
    assign napot_base = pmp_addr[i] & ~napot_mask;

    always_comb begin
      unique case (pmp_cfg[i][PmpAddrModeLsb+:2])
        PMP_A_TOR: begin
          range_low  = (i == 0) ? '0 : pmp_addr[(i+PmpEntries-1)%PmpEntries];
          range_high = {1'b0, pmp_addr[i]};
        end
        PMP_A_NA4: begin
          range_low  = pmp_addr[i];
          range_high = {1'b0, pmp_addr[i]} + (UnitWidth + 1)'(1);
        end
        default: begin
          range_low  = napot_base;
          range_high = {1'b0, napot_base} + {1'b0, napot_mask} + (UnitWidth + 1)'(1);
        end
      endcase
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        pmp.rule_on[i]     <= 1'b0;
        pmp.rule_low[i]    <= '0;
        pmp.rule_high[i]   <= '0;
        pmp.rule_read[i]   <= 1'b0;
        pmp.rule_write[i]  <= 1'b0;
        pmp.rule_locked[i] <= 1'b0;
      end else if (pmp_written_q) begin
        pmp.rule_on[i]     <= pmp_cfg[i][PmpAddrModeLsb+:2] != PMP_A_OFF;
        pmp.rule_low[i]    <= range_low;
        pmp.rule_high[i]   <= range_high;
        pmp.rule_read[i]   <= pmp_cfg[i][PmpR];
        pmp.rule_write[i]  <= pmp_cfg[i][PmpW];
        pmp.rule_locked[i] <= pmp_cfg[i][PmpL];
      end
    end
  end

  // Register the effective privilege
  always_ff @(posedge clk) begin
    if (rst) pmp.machine_mode <= 1'b1;
    else pmp.machine_mode <= ((priv == PRIV_M && status_mprv) ? status_mpp : priv) == PRIV_M;
  end

  // Write the control register
  always_ff @(posedge clk) begin
    if (rst) begin
      ctrl_lockout_window     <= CTRL_LOCKOUT_RESET;
      ctrl_mdp_clear_interval <= CTRL_MDP_CLEAR_RESET;
      ctrl_waypred_enable     <= 1'b1;
      ctrl_mdp_enable         <= 1'b1;
    end else if (write_enable && select_ctrl) begin
      ctrl_lockout_window     <= csr_wdata[CTRL_LOCKOUT_LSB+:CTRL_LOCKOUT_WIDTH];
      ctrl_mdp_clear_interval <= csr_wdata[CTRL_MDP_CLEAR_LSB+:CTRL_MDP_CLEAR_WIDTH];
      ctrl_waypred_enable     <= csr_wdata[CTRL_WAYPRED_ENABLE_BIT];
      ctrl_mdp_enable         <= csr_wdata[CTRL_MDP_ENABLE_BIT];
    end
  end

endmodule
