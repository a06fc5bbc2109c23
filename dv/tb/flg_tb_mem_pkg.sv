// Memory attribute and protection reference

package flg_tb_mem_pkg;
  import flg_pkg::*;

  localparam int PmpAddrWidth = PA_WIDTH - 2;

  // Pages of the single-hart scenarios
  localparam logic [PA_WIDTH-1:0] IO_PAGE = 56'h0000_1000_4000;
  localparam logic [PA_WIDTH-1:0] IO_ERROR_PAGE = 56'h0000_1000_8000;
  localparam logic [PA_WIDTH-1:0] NC_PAGE = 56'h0000_2000_4000;
  localparam logic [PA_WIDTH-1:0] HOLE_PAGE = 56'h0000_3800_0000;
  localparam logic [PA_WIDTH-1:0] SPLIT_PAGES = 56'h0000_8050_0000;
  localparam logic [PA_WIDTH-1:0] PMP_PAGES = 56'h0000_8060_0000;
  localparam logic [VA_WIDTH-1:0] SPLIT_VA = 64'h0000_0015_0000_0000;
  localparam logic [VA_WIDTH-1:0] UNCACHED_VA = 64'h0000_0016_0000_0000;
  localparam logic [VA_WIDTH-1:0] CODE_BASE = 64'h0000_0000_0001_0000;

  // Tags that scenarios put on operations for the core's checks
  localparam int CHECK_SPLIT_HIT = 1;
  localparam int CHECK_PAIR = 2;
  localparam int CHECK_ORDERING = 3;
  localparam int CHECK_MDP_PAIR = 4;
  localparam int CHECK_FORWARD = 5;
  localparam int CHECK_FORWARD_WAIT = 6;
  localparam int CHECK_NO_FLUSH = 7;
  localparam int CHECK_INVAL_OLDER = 8;
  localparam int CHECK_INVAL_YOUNGER = 9;
  localparam int CHECK_RACE_HOLD = 10;
  localparam int CHECK_RACE_OLDER = 11;
  localparam int CHECK_RACE_NAMED = 12;
  localparam int CHECK_RACE_YOUNGER = 13;
  localparam int CHECK_RACE_GATED = 14;
  localparam int CHECK_DRAIN_STORE = 15;
  localparam int CHECK_DRAIN_CLOSE = 16;
  localparam int CHECK_SWEEP_WARM = 17;
  localparam int CHECK_SWEEP_MISS = 18;
  localparam int CHECK_SWEEP_HIT = 19;
  localparam int CHECK_SWEEP_BANK = 20;
  localparam int CHECK_SWEEP_FORWARD = 21;
  localparam int CHECK_SWEEP_VIOLATION = 22;
  localparam int CHECK_SWEEP_HOLD = 23;
  localparam int CHECK_SWEEP_STORE = 24;
  localparam int CHECK_SWEEP_CLOSE = 25;
  localparam int CHECK_ERROR_LOAD = 26;
  localparam int CHECK_ERROR_STREAM = 27;
  localparam int CHECK_EXPOSE_LATE = 28;
  localparam int CHECK_EXPOSE_ORDER = 29;
  localparam int CHECK_EXPOSE_NAMED = 30;
  localparam int CHECK_EXPOSE_YOUNGER = 31;
  localparam int CHECK_EPOCH_OLDER = 32;
  localparam int CHECK_EPOCH_ERROR = 33;
  localparam int CHECK_EPOCH_YOUNGER = 34;
  localparam int CHECK_SFENCE_HELD = 35;

  // One CSR access of a setup or of a CSR instruction in the program
  typedef struct {
    int group;
    logic [CSR_ADDR_WIDTH-1:0] addr;
    bit write;
    logic [XLEN-1:0] data;
  } csr_access_t;

  // A committed store to non-cacheable memory or I/O, waiting for its device write
  typedef struct {
    logic [PA_WIDTH-1:0] pa;
    int bytes;
    logic [XLEN-1:0] data;
    bit error;
    int prog_index;
  } uncached_store_t;
  localparam logic [XLEN-1:0] PmpAddrMask = (64'd1 << PmpAddrWidth) - 1;

  // Class of a physical address in the default map of the top
  function automatic pma_class_e pma_class(logic [PA_WIDTH-1:0] pa);
    for (int i = 0; i < PMA_REGIONS; i++) begin
      if (pa >= PMA_BASE_DEFAULT[i] && pa < PMA_LIMIT_DEFAULT[i])
        return pma_class_e'(PMA_CLASS_DEFAULT[i]);
    end
    return PMA_NONE;
  endfunction

  function automatic bit pma_uncached(logic [PA_WIDTH-1:0] pa);
    return pma_class(pa) inside {PMA_IO, PMA_NONCACHEABLE};
  endfunction

  // PMP registers and check, after the privileged specification at a 4-byte grain
  class flg_pmp_model;
    logic [7:0] cfg[PMP_ENTRIES];
    logic [PmpAddrWidth-1:0] addr[PMP_ENTRIES];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (cfg[i]) cfg[i] = '0;
      foreach (addr[i]) addr[i] = '0;
    endfunction

    function flg_pmp_model copy();
      flg_pmp_model other;
      other = new();
      other.cfg = cfg;
      other.addr = addr;
      return other;
    endfunction

    function bit locked(int i);
      return cfg[i][PMP_CFG_L];
    endfunction

    function logic [1:0] mode(int i);
      return cfg[i][PMP_CFG_A_LSB+:2];
    endfunction

    // Tell whether the block implements a CSR address of the PMP
    static function bit is_pmp_csr(logic [CSR_ADDR_WIDTH-1:0] csr);
      return csr == CSR_PMPCFG0 || csr == CSR_PMPCFG2 ||
          (csr >= CSR_PMPADDR0 && csr < CSR_PMPADDR0 + PMP_ENTRIES);
    endfunction

    function logic [XLEN-1:0] read(logic [CSR_ADDR_WIDTH-1:0] csr);
      logic [XLEN-1:0] value;
      int first;
      value = '0;
      if (csr == CSR_PMPCFG0 || csr == CSR_PMPCFG2) begin
        first = csr == CSR_PMPCFG0 ? 0 : 8;
        for (int i = 0; i < 8; i++) value[8*i+:8] = cfg[first+i];
      end else if (is_pmp_csr(csr)) begin
        value = XLEN'(addr[int'(csr-CSR_PMPADDR0)]);
      end
      return value;
    endfunction

    // Store a configuration byte with its WARL rules: R=0 with W=1 keeps W clear,
    // and the reserved bits 6:5 read as zero
    function logic [7:0] legal_cfg(logic [7:0] value);
      value[6:5] = 2'b00;
      if (!value[PMP_CFG_R]) value[PMP_CFG_W] = 1'b0;
      return value;
    endfunction

    function void write(logic [CSR_ADDR_WIDTH-1:0] csr, logic [XLEN-1:0] value);
      int first;
      int i;
      if (csr == CSR_PMPCFG0 || csr == CSR_PMPCFG2) begin
        first = csr == CSR_PMPCFG0 ? 0 : 8;
        for (int b = 0; b < 8; b++) if (!locked(first + b)) cfg[first+b] = legal_cfg(value[8*b+:8]);
      end else if (is_pmp_csr(csr)) begin
        i = int'(csr - CSR_PMPADDR0);
        if (locked(i)) return;
        if (i + 1 < PMP_ENTRIES && locked(i + 1) && mode(i + 1) == PMP_A_TOR) return;
        addr[i] = value[PmpAddrWidth-1:0];
      end
    endfunction

    // Byte range [low, high) of entry i; empty when high <= low
    function void range(int i, output logic [63:0] low, output logic [63:0] high);
      logic [63:0] word;
      int ones;
      low  = 0;
      high = 0;
      word = 64'(addr[i]);
      case (mode(
          i
      ))
        PMP_A_TOR: begin
          low  = i == 0 ? 64'd0 : 64'(addr[i-1]) << 2;
          high = word << 2;
        end
        PMP_A_NA4: begin
          low  = word << 2;
          high = low + 4;
        end
        PMP_A_NAPOT: begin
          ones = 0;
          while (ones < PmpAddrWidth && word[ones]) ones++;
          if (ones >= PmpAddrWidth) begin
            low  = 0;
            high = 64'd1 << (PmpAddrWidth + 2);
          end else begin
            low  = (word & ~((64'd1 << (ones + 1)) - 1)) << 2;
            high = low + (64'd1 << (ones + 3));
          end
        end
        default: ;
      endcase
    endfunction

    // Check bytes [pa, pa+bytes) at the effective privilege
    function bit allows(logic [PA_WIDTH-1:0] pa, int bytes, bit need_read, bit need_write,
                        logic [PRIV_WIDTH-1:0] effective, bit skip_unlocked = 1'b0);
      logic [63:0] low;
      logic [63:0] high;
      logic [63:0] first;
      logic [63:0] last;
      first = 64'(pa);
      last  = first + 64'(bytes) - 1;
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        if (mode(i) == PMP_A_OFF) continue;

        // Read "applies only when locked" as skipping unlocked entries in M mode, to find
        // the accesses on which that reading and the privileged specification differ
        if (skip_unlocked && effective == PRIV_M && !locked(i)) continue;
        range(i, low, high);
        if (high <= low || last < low || first >= high) continue;
        if (first < low || last >= high) return 1'b0;
        if (effective == PRIV_M && !locked(i)) return 1'b1;
        if (need_read && !cfg[i][PMP_CFG_R]) return 1'b0;
        if (need_write && !cfg[i][PMP_CFG_W]) return 1'b0;
        return 1'b1;
      end
      return effective == PRIV_M;
    endfunction
  endclass

  // Check the PMP model on fixed cases whose results follow from the privileged
  // specification, returning the number of cases it gets wrong
  function automatic int pmp_self_test();
    flg_pmp_model pmp;
    int wrong;
    wrong = 0;
    pmp   = new();

    // No entry: M passes, S and U fail
    wrong += !pmp.allows(56'h1000, 8, 1'b1, 1'b0, PRIV_M);
    wrong += pmp.allows(56'h1000, 8, 1'b1, 1'b0, PRIV_S);
    wrong += pmp.allows(56'h1000, 8, 1'b0, 1'b1, PRIV_U);

    // WARL: W without R reads back clear, bits 6:5 read as zero, X is kept
    pmp.write(CSR_PMPCFG0, 64'h0000_0000_0000_6702);
    wrong += pmp.read(CSR_PMPCFG0) != 64'h0000_0000_0000_0700;
    pmp.write(CSR_PMPADDR0 + 12'd2, 64'hFFFF_FFFF_FFFF_FFFF);
    wrong += pmp.read(CSR_PMPADDR0 + 12'd2) != 64'h003F_FFFF_FFFF_FFFF;

    // Entry 0 TOR up to 0x100 with R, entry 1 NAPOT of 64 bytes at 0x100 with R and W
    pmp.write(CSR_PMPADDR0, 64'h40);
    pmp.write(CSR_PMPADDR0 + 12'd1, (64'h100 >> 2) | 64'h7);
    pmp.write(CSR_PMPCFG0, 64'h0000_0000_0000_1B09);
    wrong += !pmp.allows(56'h0, 8, 1'b1, 1'b0, PRIV_U);
    wrong += pmp.allows(56'hF8, 8, 1'b0, 1'b1, PRIV_S);
    wrong += !pmp.allows(56'h13C, 4, 1'b0, 1'b1, PRIV_U);
    wrong += pmp.allows(56'h13C, 8, 1'b1, 1'b0, PRIV_S);

    // A partial match fails even in M mode on an unlocked entry
    wrong += pmp.allows(56'hFC, 8, 1'b1, 1'b0, PRIV_M);
    wrong += !pmp.allows(56'hF8, 8, 1'b0, 1'b1, PRIV_M);

    // Locking entry 1 as TOR locks pmpaddr0 and pmpaddr1, and checks M
    pmp.write(CSR_PMPADDR0 + 12'd1, 64'h60);
    pmp.write(CSR_PMPCFG0, 64'h0000_0000_0000_8909);
    pmp.write(CSR_PMPADDR0, 64'h10);
    pmp.write(CSR_PMPADDR0 + 12'd1, 64'h70);
    pmp.write(CSR_PMPCFG0, 64'h0000_0000_0000_0B0B);
    wrong += pmp.read(CSR_PMPADDR0) != 64'h40 || pmp.read(CSR_PMPADDR0 + 12'd1) != 64'h60;
    wrong += pmp.read(CSR_PMPCFG0) != 64'h0000_0000_0000_890B;
    wrong += pmp.allows(56'h100, 8, 1'b0, 1'b1, PRIV_M);
    wrong += !pmp.allows(56'h100, 8, 1'b1, 1'b0, PRIV_M);

    // NA4 and an empty TOR range
    pmp.write(CSR_PMPADDR0 + 12'd3, 64'h200 >> 2);
    pmp.write(CSR_PMPADDR0 + 12'd4, 64'h100 >> 2);
    pmp.write(CSR_PMPCFG0, 64'h0000_000B_1300_0000);
    wrong += !pmp.allows(56'h200, 4, 1'b0, 1'b1, PRIV_S);
    wrong += pmp.allows(56'h200, 8, 1'b1, 1'b0, PRIV_S);
    wrong += pmp.allows(56'h180, 4, 1'b1, 1'b0, PRIV_S);

    // Reset clears every lock
    pmp.reset();
    pmp.write(CSR_PMPADDR0, 64'h10);
    wrong += pmp.read(CSR_PMPADDR0) != 64'h10;
    return wrong;
  endfunction

endpackage
