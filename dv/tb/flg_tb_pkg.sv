// Top-level testbench classes

package flg_tb_pkg;
  import flg_pkg::*;
  import flg_tb_mem_pkg::*;

  // Physical memory map of the testbench
  localparam logic [PA_WIDTH-1:0] TABLE_BASE = 56'h0000_0080_0000;
  localparam int TABLE_PAGES = 96;
  localparam logic [PA_WIDTH-1:0] TABLE_LIMIT = TABLE_BASE + TABLE_PAGES * 4096;
  localparam logic [PA_WIDTH-1:0] DATA_BASE = 56'h0000_8010_0000;
  localparam logic [PA_WIDTH-1:0] GIGA_BASE = 56'h0000_4000_0000;
  localparam logic [PA_WIDTH-1:0] MEGA_BASE = 56'h0000_9000_0000;
  localparam logic [PA_WIDTH-1:0] TERA_BASE = 56'h0000_8000_0000_0000;
  localparam logic [PA_WIDTH-1:0] BAD_TABLE = 56'h00F0_0000_0000_0000;
  localparam logic [PA_WIDTH-1:0] ERROR_BASE = 56'h0000_A000_0000;
  localparam logic [PA_WIDTH-1:0] ERROR_LIMIT = ERROR_BASE + 56'h1000;

  // Virtual memory map
  localparam logic [VA_WIDTH-1:0] DATA_VA = 64'h0000_0010_0000_0000;
  localparam logic [VA_WIDTH-1:0] TABLE_VA = 64'h0000_0011_0000_0000;
  localparam logic [VA_WIDTH-1:0] MEGA_VA = 64'h0000_0012_0020_0000;
  localparam logic [VA_WIDTH-1:0] GIGA_VA = 64'h0000_0013_4000_0000;
  localparam logic [VA_WIDTH-1:0] TERA_VA = 64'h0000_0080_0000_0000;
  localparam logic [VA_WIDTH-1:0] HIGH_VA = 64'hFFFF_FFFF_C000_0000;
  localparam logic [VA_WIDTH-1:0] FAULT_VA = 64'h0000_0014_0000_0000;

  localparam int DATA_PAGES = 32;

  localparam logic [PTE_FLAGS_WIDTH-1:0] FLAGS_RW = 8'hC7;
  localparam logic [PTE_FLAGS_WIDTH-1:0] FLAGS_POINTER = 8'h01;

  // Translation context of a test
  typedef struct {
    logic [PRIV_WIDTH-1:0] priv;
    logic [SATP_MODE_WIDTH-1:0] mode;
    logic [ASID_WIDTH-1:0] asid;
    logic sum;
    logic mxr;
    logic mprv;
    logic [PRIV_WIDTH-1:0] mpp;
  } xlate_ctx_t;

  // One memory operation of a generated workload
  typedef struct {
    mem_kind_e kind;
    mem_size_e size;
    bit is_unsigned;
    logic [VA_WIDTH-1:0] va;
    logic [XLEN-1:0] base;
    logic [OFFSET_IMM_WIDTH-1:0] offset;
    logic [XLEN-1:0] data;
    logic [FENCE_SET_WIDTH-1:0] pred;
    logic [FENCE_SET_WIDTH-1:0] succ;
    bit tso;
    bit pte_store;
    logic [VA_WIDTH-1:0] pc;
    int csr_group;
    int check_kind;
    int operand_delay;
    int data_delay;
    int pipe;
    int issue_gap;
    bit barrier;
    int measure;
    bit gap_from_next;
    bit timed;
    logic [AMO_OP_WIDTH-1:0] amo_op;
    bit aq;
    bit rl;
    bit urgent;
    bit eager;
    bit after_leader;
    int leader;
  } prog_op_t;

  // Outcome predicted for one access
  typedef struct {
    bit fault;
    logic [CAUSE_WIDTH-1:0] cause;
    logic [XLEN-1:0] tval;
    logic [PA_WIDTH-1:0] pa;
    logic [XLEN-1:0] value;
    bit split;
    int first_bytes;
    logic [PA_WIDTH-1:0] second_pa;
  } access_result_t;

  // Result of one page walk
  typedef struct {
    bit page_fault;
    bit access_fault;
    logic [PPN_WIDTH-1:0] ppn;
    logic [PAGE_LEVEL_WIDTH-1:0] level;
    logic [PTE_FLAGS_WIDTH-1:0] flags;
  } walk_result_t;

  // Knobs of a test run
  typedef struct {
    string test;
    int seed;
    int ops;
    int mode;
    int priv;
    int sum;
    int mxr;
    int load_pct;
    int store_pct;
    int fence_pct;
    int sfence_pct;
    int fault_pct;
    int misalign_pct;
    int lines;
    int set_focus;
    int flush_rate;
    int issue_delay;
    int data_delay;
    int dispatch_pct;
    int width;
    int rob_gap;
    int ptw_ready_pct;
    int sfence_ready_pct;
    int ptw_latency_min;
    int ptw_latency_max;
    int ptw_in_order;
    int sfence_delay_min;
    int sfence_delay_max;
    int creq_ready_pct;
    int resp_gap_pct;
    int resp_batch;
    int srsp_stall_pct;
    int snoop_gap_pct;
    int agent_rate;
    int l2_latency;
    int reset_at;
    int reset_count;
    int max_cycles;
    int waypred_off;
    int distance;
    int pipe;
    int data_ready;
    int rounds;
    int mshrs;
    int miss_flush;
    int violation_flush;
    int full_issue;
    int drain_check;
    int put_error_pct;
    int upgrade_pct;
    int agent_write_pct;
    int agent_put_pct;
    int min_overtaken;
    int min_wb_repeat;
    int min_held_store;
    int min_id_reuse;
    int min_error_pairs;
    int fault_flush;
    int warm_ops;
    int warm_slow;
    int resident_base_mib;
    int resident_regions;
    int lq_entries;
    int sq_entries;
  } knobs_t;

  function automatic logic [7:0] initial_byte(logic [PA_WIDTH-1:0] pa);
    logic [63:0] mixed;
    mixed = {8'd0, pa} * 64'h9E37_79B9_7F4A_7C15;
    mixed = mixed ^ (mixed >> 29);
    return mixed[47:40] ^ mixed[7:0];
  endfunction

  function automatic int size_bytes(mem_size_e size);
    return 1 << size;
  endfunction

  function automatic logic [XLEN-1:0] sext_offset(logic [OFFSET_IMM_WIDTH-1:0] offset);
    return {{(XLEN - OFFSET_IMM_WIDTH) {offset[OFFSET_IMM_WIDTH-1]}}, offset};
  endfunction

  function automatic int urange(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // New memory value written by an AMO
  function automatic logic [XLEN-1:0] amo_result(logic [AMO_OP_WIDTH-1:0] amo_op, mem_size_e size,
                                                 logic [XLEN-1:0] old, logic [XLEN-1:0] operand);
    logic signed [XLEN-1:0] old_signed;
    logic signed [XLEN-1:0] operand_signed;
    logic [XLEN-1:0] old_unsigned;
    logic [XLEN-1:0] operand_unsigned;

    // Compare words as 32-bit values, signed and unsigned
    if (size == SIZE_WORD) begin
      old_signed = {{32{old[31]}}, old[31:0]};
      operand_signed = {{32{operand[31]}}, operand[31:0]};
      old_unsigned = {32'd0, old[31:0]};
      operand_unsigned = {32'd0, operand[31:0]};
    end else begin
      old_signed = old;
      operand_signed = operand;
      old_unsigned = old;
      operand_unsigned = operand;
    end
    case (amo_op)
      AMO_SWAP: return operand;
      AMO_ADD:  return old + operand;
      AMO_XOR:  return old ^ operand;
      AMO_AND:  return old & operand;
      AMO_OR:   return old | operand;
      AMO_MIN:  return old_signed < operand_signed ? old : operand;
      AMO_MAX:  return old_signed > operand_signed ? old : operand;
      AMO_MINU: return old_unsigned < operand_unsigned ? old : operand;
      AMO_MAXU: return old_unsigned > operand_unsigned ? old : operand;
      default:  return 'x;
    endcase
  endfunction

  // Sparse page tables shared by the L2 TLB model and the reference model
  class flg_page_tables;
    logic [XLEN-1:0] ptes[logic [PA_WIDTH-1:0]];
    logic [PPN_WIDTH-1:0] root_ppn;
    logic [PA_WIDTH-1:0] next_table;
    int levels;

    function new(int levels_in);
      levels = levels_in;
      next_table = TABLE_BASE;
      root_ppn = alloc_table();
    endfunction

    function logic [PPN_WIDTH-1:0] alloc_table();
      logic [PPN_WIDTH-1:0] ppn;
      if (next_table >= TABLE_LIMIT) $fatal(1, "page table region exhausted");
      ppn = PPN_WIDTH'(next_table >> PAGE_OFFSET_WIDTH);
      next_table += 4096;
      return ppn;
    endfunction

    function bit in_table_region(logic [PA_WIDTH-1:0] pa);
      return pa >= TABLE_BASE && pa < TABLE_LIMIT;
    endfunction

    function logic [XLEN-1:0] read(logic [PA_WIDTH-1:0] pa);
      return ptes.exists(pa) ? ptes[pa] : '0;
    endfunction

    function logic [8:0] vpn_index(logic [VA_WIDTH-1:0] va, int level);
      return va[PAGE_OFFSET_WIDTH+9*level+:9];
    endfunction

    function logic [XLEN-1:0] make_pte(logic [PPN_WIDTH-1:0] ppn,
                                       logic [PTE_FLAGS_WIDTH-1:0] flags);
      return {10'd0, ppn, 2'b00, flags};
    endfunction

    // Return the PA of the PTE at the given level, building pointers above it
    function logic [PA_WIDTH-1:0] pte_address(logic [VA_WIDTH-1:0] va, int level);
      logic [PPN_WIDTH-1:0] table_ppn;
      logic [PA_WIDTH-1:0] slot;
      logic [XLEN-1:0] pte;
      table_ppn = root_ppn;
      for (int i = levels - 1; i > level; i--) begin
        slot = {table_ppn, 12'd0} + PA_WIDTH'(vpn_index(va, i)) * 8;
        pte  = read(slot);
        if (pte[PTE_V] && !pte[PTE_R] && !pte[PTE_X] && in_table_region({pte[53:10], 12'd0})) begin
          table_ppn = pte[53:10];
        end else begin
          table_ppn  = alloc_table();
          ptes[slot] = make_pte(table_ppn, FLAGS_POINTER);
        end
      end
      return {table_ppn, 12'd0} + PA_WIDTH'(vpn_index(va, level)) * 8;
    endfunction

    function void map(logic [VA_WIDTH-1:0] va, logic [PA_WIDTH-1:0] pa, int level,
                      logic [PTE_FLAGS_WIDTH-1:0] flags);
      ptes[pte_address(va, level)] = make_pte(PPN_WIDTH'(pa >> PAGE_OFFSET_WIDTH), flags);
    endfunction

    function void set_raw(logic [VA_WIDTH-1:0] va, int level, logic [XLEN-1:0] pte);
      ptes[pte_address(va, level)] = pte;
    endfunction

    function walk_result_t walk(logic [VPN_WIDTH-1:0] vpn);
      walk_result_t result;
      logic [PPN_WIDTH-1:0] table_ppn;
      logic [PA_WIDTH-1:0] slot;
      logic [XLEN-1:0] pte;
      logic [PPN_WIDTH-1:0] leaf_ppn;
      logic [VA_WIDTH-1:0] va;
      result = '{default: '0};
      va = {vpn, 12'd0};
      table_ppn = root_ppn;
      for (int i = levels - 1; i >= 0; i--) begin
        slot = {table_ppn, 12'd0} + PA_WIDTH'(vpn_index(va, i)) * 8;
        if (!in_table_region(slot)) begin
          result.access_fault = 1'b1;
          return result;
        end
        pte = read(slot);
        if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W])) begin
          result.page_fault = 1'b1;
          return result;
        end
        if (pte[PTE_R] || pte[PTE_X]) begin
          leaf_ppn = pte[53:10];
          if (i > 0 && (leaf_ppn & ((44'd1 << (9 * i)) - 1)) != 0) begin
            result.page_fault = 1'b1;
            return result;
          end
          result.flags = pte[7:0];
          if (i == 3) begin
            result.level = PAGE_1G;
            result.ppn   = leaf_ppn | (PPN_WIDTH'(vpn_index(va, 2)) << 18);
          end else begin
            result.level = PAGE_LEVEL_WIDTH'(i);
            result.ppn   = leaf_ppn;
          end
          return result;
        end
        if (i == 0) begin
          result.page_fault = 1'b1;
          return result;
        end
        table_ppn = pte[53:10];
      end
      return result;
    endfunction
  endclass

  // Transaction-level reference model of one hart
  class flg_ref_model;
    logic [7:0] mem[logic [PA_WIDTH-1:0]];
    flg_page_tables tables;
    xlate_ctx_t ctx;
    flg_pmp_model pmp;
    logic [PA_WIDTH-1:0] error_base;
    logic [PA_WIDTH-1:0] error_limit;
    bit pmp_skip_unlocked;

    function new(flg_page_tables tables_in, xlate_ctx_t ctx_in);
      tables = tables_in;
      ctx = ctx_in;
      pmp = new();
      error_base = ERROR_BASE;
      error_limit = ERROR_LIMIT;
    endfunction

    function logic [7:0] read_byte(logic [PA_WIDTH-1:0] pa);
      return mem.exists(pa) ? mem[pa] : initial_byte(pa);
    endfunction

    function logic [XLEN-1:0] read_dword(logic [PA_WIDTH-1:0] pa);
      logic [XLEN-1:0] value;
      for (int i = 0; i < 8; i++) value[8*i+:8] = read_byte(pa + PA_WIDTH'(i));
      return value;
    endfunction

    function void write_byte(logic [PA_WIDTH-1:0] pa, logic [7:0] value);
      mem[pa] = value;
    endfunction

    function logic [PRIV_WIDTH-1:0] effective_priv();
      return (ctx.priv == PRIV_M && ctx.mprv) ? ctx.mpp : ctx.priv;
    endfunction

    function bit translating();
      return effective_priv() != PRIV_M &&
          (ctx.mode == SATP_MODE_SV39 || ctx.mode == SATP_MODE_SV48);
    endfunction

    function bit in_error_range(logic [PA_WIDTH-1:0] pa);
      return pa >= error_base && pa < error_limit;
    endfunction

    // Translate and check one access in program order, in two parts when it crosses a doubleword
    function access_result_t check(logic [VA_WIDTH-1:0] va, mem_size_e size, bit is_store);
      access_result_t first;
      access_result_t second;
      int bytes;
      bytes = size_bytes(size);
      if (int'(va[2:0]) + bytes <= 8) return check_part(va, bytes, is_store, 1'b0);

      // Report the first part's fault, else the second part's with its own address
      first = check_part(va, 8 - int'(va[2:0]), is_store, 1'b1);
      if (first.fault) return first;
      second = check_part({va[63:3], 3'd0} + 64'd8, bytes - first.first_bytes, is_store, 1'b1);
      if (second.fault) return second;
      first.split = 1'b1;
      first.second_pa = second.pa;
      return first;
    endfunction

    // Translate one part and check it against the PMA map, the PMP and the error range
    function access_result_t check_part(logic [VA_WIDTH-1:0] va, int bytes, bit is_store,
                                        bit in_split);
      access_result_t result;
      result = translate(va, is_store);
      result.first_bytes = bytes;
      if (result.fault) return result;
      if (!permitted(
              result.pa, bytes, !is_store, is_store
          ) || (in_split && pma_class(
              result.pa
          ) != PMA_MEMORY)) begin
        result.fault = 1'b1;
        result.cause = is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        return result;
      end

      // A load answered with an error faults; a store there is dropped after commit
      if (!is_store && in_error_range(result.pa)) begin
        result.fault = 1'b1;
        result.cause = CAUSE_LOAD_ACCESS;
      end
      return result;
    endfunction

    // PMA region and PMP permission of bytes [pa, pa+bytes)
    function bit permitted(logic [PA_WIDTH-1:0] pa, int bytes, bit need_read, bit need_write);
      if (pma_class(pa) == PMA_NONE) return 1'b0;
      return pmp.allows(pa, bytes, need_read, need_write, effective_priv(), pmp_skip_unlocked);
    endfunction

    // Virtual to physical, with the faults of the address check and of translation
    function access_result_t translate(logic [VA_WIDTH-1:0] va, bit is_store);
      access_result_t result;
      logic [PRIV_WIDTH-1:0] effective;
      walk_result_t walked;
      int page_bits;
      bit allowed;
      result = '{default: '0};
      result.tval = va;
      effective = effective_priv();

      if (!translating()) begin
        if (va[63:56] != 0) begin
          result.fault = 1'b1;
          result.cause = is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        end
        result.pa = va[55:0];
        return result;
      end

      if ((ctx.mode == SATP_MODE_SV39 && va[63:38] != {26{va[38]}}) ||
          (ctx.mode == SATP_MODE_SV48 && va[63:47] != {17{va[47]}})) begin
        result.fault = 1'b1;
        result.cause = is_store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
        return result;
      end

      walked = tables.walk(va[63:12]);
      if (walked.access_fault) begin
        result.fault = 1'b1;
        result.cause = is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        return result;
      end

      allowed = !walked.page_fault;
      if (is_store) allowed &= walked.flags[PTE_W] && walked.flags[PTE_D];
      else allowed &= walked.flags[PTE_R] || (walked.flags[PTE_X] && ctx.mxr);
      if (effective == PRIV_U) allowed &= walked.flags[PTE_U];
      if (effective == PRIV_S) allowed &= !walked.flags[PTE_U] || ctx.sum;
      allowed &= walked.flags[PTE_A];
      if (!allowed) begin
        result.fault = 1'b1;
        result.cause = is_store ? CAUSE_STORE_PAGE_FAULT : CAUSE_LOAD_PAGE_FAULT;
        return result;
      end

      page_bits = 12 + 9 * int'(walked.level);
      result.pa = ({walked.ppn, 12'd0} & ~((56'd1 << page_bits) - 1)) |
          (va[55:0] & ((56'd1 << page_bits) - 1));
      return result;
    endfunction

    // Faults of an LR, SC or AMO, which is never split and needs cacheable memory
    function access_result_t check_atomic(logic [VA_WIDTH-1:0] va, mem_size_e size,
                                          mem_kind_e kind);
      access_result_t result;
      bit is_store;
      int bytes;
      is_store = kind != KIND_LR;
      bytes = size_bytes(size);
      result = '{default: '0};
      result.tval = va;
      if ((int'(va[2:0]) & (bytes - 1)) != 0) begin
        result.fault = 1'b1;
        result.cause = is_store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
        return result;
      end
      result = translate(va, is_store);
      if (result.fault) return result;
      if (pma_class(
              result.pa
          ) != PMA_MEMORY || !pmp.allows(
              result.pa, bytes, kind != KIND_SC, is_store, effective_priv()
          ) || in_error_range(
              result.pa
          )) begin
        result.fault = 1'b1;
        result.cause = is_store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
      end
      return result;
    endfunction

    // Physical address of byte i of a checked access
    function logic [PA_WIDTH-1:0] byte_pa(access_result_t result, int i);
      if (result.split && i >= result.first_bytes)
        return result.second_pa + PA_WIDTH'(i - result.first_bytes);
      return result.pa + PA_WIDTH'(i);
    endfunction

    function access_result_t load(prog_op_t op);
      access_result_t result;
      logic [XLEN-1:0] raw;
      int bytes;
      result = check(op.va, op.size, 1'b0);
      if (result.fault) return result;
      bytes = size_bytes(op.size);
      raw   = '0;
      for (int i = 0; i < bytes; i++) raw[8*i+:8] = read_byte(byte_pa(result, i));
      if (!op.is_unsigned && bytes < 8 && raw[8*bytes-1]) raw |= ~((64'd1 << (8 * bytes)) - 1);
      result.value = raw;
      return result;
    endfunction

    // Result of an LR or AMO in program order: the old value, sign-extended for a word,
    // and for an AMO the new value written
    function access_result_t atomic(prog_op_t op);
      access_result_t result;
      logic [XLEN-1:0] old;
      logic [XLEN-1:0] updated;
      result = check_atomic(op.va, op.size, op.kind);
      if (result.fault || !(op.kind inside {KIND_LR, KIND_AMO})) return result;
      old = read_dword(result.pa);
      if (op.size == SIZE_WORD) old = {{32{old[31]}}, old[31:0]};
      result.value = old;
      if (op.kind == KIND_AMO) begin
        updated = amo_result(op.amo_op, op.size, old, op.data);
        for (int i = 0; i < size_bytes(op.size); i++)
        write_byte(result.pa + PA_WIDTH'(i), updated[8*i+:8]);
      end
      return result;
    endfunction

    function access_result_t store(prog_op_t op);
      access_result_t result;
      logic [PA_WIDTH-1:0] pa;
      result = check(op.va, op.size, 1'b1);
      if (result.fault) return result;
      for (int i = 0; i < size_bytes(op.size); i++) begin
        pa = byte_pa(result, i);
        if (in_error_range(pa)) continue;
        write_byte(pa, op.data[8*i+:8]);
        if (tables.in_table_region(pa))
          tables.ptes[{pa[55:3], 3'd0}] = read_dword({pa[55:3], 3'd0});
      end
      return result;
    endfunction
  endclass

  // Workload generator and directed scenarios
  class flg_workload;
    knobs_t knobs;
    xlate_ctx_t ctx;
    flg_page_tables tables;
    prog_op_t ops[$];
    logic [VA_WIDTH-1:0] good_lines[$];
    logic [VA_WIDTH-1:0] fault_lines[$];
    logic [PA_WIDTH-1:0] touched_lines[$];
    logic [VA_WIDTH-1:0] stored_words[$];
    logic [VA_WIDTH-1:0] resident_lines[$];
    logic [VA_WIDTH-1:0] prime_vpns[$];
    logic [PA_WIDTH-1:0] data_page[DATA_PAGES];
    bit expect_stale_answer;
    bit expect_miss_across;
    logic [PA_WIDTH-1:0] agent_base;
    int agent_lines;
    logic [PA_WIDTH-1:0] store_lines[$];
    logic [PA_WIDTH-1:0] conflict_lines[$];
    bit expect_evictions;

    function new(knobs_t knobs_in);
      knobs = knobs_in;
      ctx.priv = PRIV_WIDTH'(knobs.priv);
      ctx.mode = knobs.mode == 0 ? SATP_MODE_BARE : (knobs.mode == 2 ? SATP_MODE_SV48 : SATP_MODE_SV39);
      ctx.asid = ASID_WIDTH'(16'h0005 + knobs.seed % 64);
      ctx.sum = knobs.sum != 0;
      ctx.mxr = knobs.mxr != 0;
      ctx.mprv = 1'b0;
      ctx.mpp = PRIV_M;
      read_singlehart_knobs();
      read_race_knobs();
      read_sweep_knobs();
      read_flush_knobs();
      read_corner_knobs();
      read_coherence_knobs();
      tables = new(knobs.mode == 2 ? 4 : 3);
    endfunction

    function bit translating();
      return effective_priv() != PRIV_M && ctx.mode != SATP_MODE_BARE;
    endfunction

    function logic [PRIV_WIDTH-1:0] effective_priv();
      return (ctx.priv == PRIV_M && ctx.mprv) ? ctx.mpp : ctx.priv;
    endfunction

    // Build the address space and the workload
    function void build();
      build_mappings();
      case (knobs.test)
        "load_sizes", "store_sizes": build_sizes();
        "load_alias", "store_alias": build_alias();
        "latency": build_latency();
        "bank_pairs": build_bank_pairs();
        "mispredict_forward", "mispredict_fault": build_mispredict_follow();
        "mispredict_bank": build_mispredict_bank();
        "sfence_younger", "sfence_miss_across", "sfence_stale_l2tlb": build_sfence();
        "store_load_distance": build_distance();
        "mshr_handover": build_handover();
        "sb_snoop": build_sb_snoop();
        "fence_drain": build_fence_drain();
        "evict_mix": build_evict_mix();
        "way_reads": build_way_reads();
        "resident": build_resident();
        "streaming": build_streaming();
        "store_streaming": build_store_streaming();
        "slow_producer": build_slow_producer();
        "page_copy": build_page_copy();
        "fault_flush": build_fault_flush();
        "alias_handover": build_alias_handover();
        "flush_race": build_flush_race();
        "sb_drain_race": build_sb_drain_race();
        "lq_sweep": build_lq_sweep();
        "sq_sweep": build_sq_sweep();
        "flush_full": build_flush_full();
        "error_cancel": build_error_cancel();
        "fence_expose": build_fence_expose();
        "epoch_error": build_epoch_error();
        "sfence_hold": build_sfence_hold();
        "snoop_clean": build_snoop_clean();
        "atomic_error": build_atomic_error();
        "atomic_hold": build_atomic_hold();
        "atomic_spell": build_atomic_spell();
        "getm_wait": build_getm_wait();
        "drain_fill_stream": build_drain_fill_stream();
        "fault_mispredict": build_fault_mispredict();
        default: begin
          if (singlehart_scenario()) build_singlehart();
          else build_random(knobs.ops);
        end
      endcase
      build_readback();
      finish_singlehart();
    endfunction

    function void add_region_lines(logic [VA_WIDTH-1:0] va, logic [PA_WIDTH-1:0] pa, int count,
                                   int stride);
      for (int i = 0; i < count; i++) begin
        good_lines.push_back(va + VA_WIDTH'(i * stride));
        touched_lines.push_back(pa + PA_WIDTH'(i * stride));
      end
    endfunction

    function void build_mappings();
      int order[DATA_PAGES];
      int pick;
      int swap;
      logic [PTE_FLAGS_WIDTH-1:0] flags;

      // Shuffle physical data pages
      for (int i = 0; i < DATA_PAGES; i++) order[i] = i;
      for (int i = DATA_PAGES - 1; i > 0; i--) begin
        pick = urange(0, i);
        swap = order[i];
        order[i] = order[pick];
        order[pick] = swap;
      end
      for (int i = 0; i < DATA_PAGES; i++) data_page[i] = DATA_BASE + PA_WIDTH'(order[i] * 4096);

      if (!translating()) begin
        for (int i = 0; i < DATA_PAGES; i++) begin
          for (int line = 0; line < 64; line++) begin
            touched_lines.push_back(data_page[i] + PA_WIDTH'(line * 64));
          end
        end
        pick_lines_bare();
        return;
      end

      // Map data pages, superpages and the table window
      flags = FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00);
      for (int i = 0; i < DATA_PAGES; i++) begin
        tables.map(DATA_VA + VA_WIDTH'(i * 4096), data_page[i], 0, flags);
        for (int line = 0; line < 64; line++) begin
          touched_lines.push_back(data_page[i] + PA_WIDTH'(line * 64));
        end
      end
      tables.map(MEGA_VA, MEGA_BASE, 1, flags);
      tables.map(GIGA_VA, GIGA_BASE, 2, flags);
      tables.map(HIGH_VA, GIGA_BASE + 56'h0010_0000, 0, flags | 8'h20);
      if (tables.levels == 4) tables.map(TERA_VA, TERA_BASE, 3, flags);
      pick_lines_translated();
      if (knobs.fault_pct > 0) build_fault_pages(flags);
      for (int i = 0; i < TABLE_PAGES; i++) begin
        tables.map(TABLE_VA + VA_WIDTH'(i * 4096), TABLE_BASE + PA_WIDTH'(i * 4096), 0, flags);
      end
    endfunction

    // Choose the hot lines, optionally crowding a few sets
    function void pick_lines_translated();
      int page;
      int line;
      for (int i = 0; i < knobs.lines; i++) begin
        page = urange(0, DATA_PAGES - 1);
        line = knobs.set_focus > 0 ? urange(0, knobs.set_focus - 1) : urange(0, 63);
        good_lines.push_back(DATA_VA + VA_WIDTH'(page * 4096 + line * 64));
      end
      add_region_lines(MEGA_VA + 64'h1_2340, MEGA_BASE + 56'h1_2340, 2, 4160);
      add_region_lines(GIGA_VA + 64'h345_6780, GIGA_BASE + 56'h345_6780, 2, 64);
      add_region_lines(HIGH_VA + 64'h0440, GIGA_BASE + 56'h0010_0440, 2, 64);
      if (tables.levels == 4) begin
        add_region_lines(TERA_VA + 64'h12_3456_7800, TERA_BASE + 56'h12_3456_7800, 2, 64);
      end
    endfunction

    function void pick_lines_bare();
      int page;
      int line;
      for (int i = 0; i < knobs.lines; i++) begin
        page = urange(0, DATA_PAGES - 1);
        line = knobs.set_focus > 0 ? urange(0, knobs.set_focus - 1) : urange(0, 63);
        good_lines.push_back(VA_WIDTH'(data_page[page]) + VA_WIDTH'(line * 64));
      end
      if (knobs.fault_pct > 0) begin
        fault_lines.push_back(64'h0100_0000_8010_0000);
        fault_lines.push_back(64'h8000_0000_8010_0040);
        fault_lines.push_back(VA_WIDTH'(ERROR_BASE) + 64'h0240);
      end
    endfunction

    // One page per fault kind
    function void build_fault_pages(logic [PTE_FLAGS_WIDTH-1:0] flags);
      logic [VA_WIDTH-1:0] va;
      logic [PA_WIDTH-1:0] pa;
      pa = DATA_BASE + 56'h10_0000;
      va = FAULT_VA;

      // Unmapped page
      fault_lines.push_back(va + 64'h0080);

      // W without R, A clear, D clear, X only, wrong U
      tables.map(va + 64'h1000, pa, 0, (flags & ~8'h02) | 8'h04);
      fault_lines.push_back(va + 64'h1040);
      tables.map(va + 64'h2000, pa + 56'h1000, 0, flags & ~8'h40);
      fault_lines.push_back(va + 64'h2080);
      tables.map(va + 64'h3000, pa + 56'h2000, 0, flags & ~8'h80);
      fault_lines.push_back(va + 64'h30C0);
      tables.map(va + 64'h4000, pa + 56'h3000, 0, 8'h49 | (flags & 8'h10));
      fault_lines.push_back(va + 64'h4100);
      tables.map(va + 64'h5000, pa + 56'h4000, 0, flags ^ 8'h10);
      fault_lines.push_back(va + 64'h5140);
      for (int i = 0; i < 5; i++) touched_lines.push_back(pa + PA_WIDTH'(i * 4096 + 64 * (i + 1)));

      // Misaligned superpage and a walk that leaves the table region
      tables.map(FAULT_VA + 64'h20_0000, MEGA_BASE + 56'h20_1000, 1, flags);
      fault_lines.push_back(FAULT_VA + 64'h20_0180);
      tables.set_raw(FAULT_VA + 64'h4000_0000, 1, {10'd0, 44'(BAD_TABLE >> 12), 10'h001});
      fault_lines.push_back(FAULT_VA + 64'h4000_01C0);

      // Non-canonical address
      fault_lines.push_back(DATA_VA ^ 64'h0004_0000_0000_0000);

      // Error response from the L2
      tables.map(va + 64'h6000, ERROR_BASE, 0, flags);
      fault_lines.push_back(va + 64'h6180);
    endfunction

    function prog_op_t blank_op(mem_kind_e kind);
      prog_op_t op;
      op = '{kind: kind, size: SIZE_DOUBLE, default: '0};
      op.pipe = -1;
      op.issue_gap = -1;
      op.operand_delay = urange(0, knobs.issue_delay);
      op.data_delay = urange(0, knobs.data_delay);
      return op;
    endfunction

    function void set_address(ref prog_op_t op, input logic [VA_WIDTH-1:0] va);
      op.va = va;
      op.offset = chance(30) ? '0 : OFFSET_IMM_WIDTH'($urandom);
      op.base = va - sext_offset(op.offset);
    endfunction

    function logic [VA_WIDTH-1:0] pick_address(mem_size_e size, bit allow_fault);
      logic [VA_WIDTH-1:0] line;
      int bytes;
      int word;
      bytes = size_bytes(size);
      word  = urange(0, 7);

      // Faulting pages take only aligned accesses, so one cause applies
      if (allow_fault && fault_lines.size() > 0 && chance(knobs.fault_pct)) begin
        line = fault_lines[urange(0, fault_lines.size()-1)];
        return line + VA_WIDTH'(word * 8 + urange(0, 8 / bytes - 1) * bytes);
      end

      line = good_lines[urange(0, good_lines.size()-1)];
      if (bytes > 1 && chance(knobs.misalign_pct))
        return line + VA_WIDTH'(word * 8 + 8 - (bytes >> 1));
      return line + VA_WIDTH'(word * 8 + urange(0, 8 / bytes - 1) * bytes);
    endfunction

    function prog_op_t random_load();
      prog_op_t op;
      op = blank_op(KIND_LOAD);
      op.size = mem_size_e'($urandom_range(3));
      op.is_unsigned = op.size != SIZE_DOUBLE && chance(50);
      set_address(op, pick_address(op.size, 1'b1));
      return op;
    endfunction

    function prog_op_t random_store();
      prog_op_t op;
      op = blank_op(KIND_STORE);
      op.size = mem_size_e'($urandom_range(3));
      op.data = {$urandom, $urandom};
      set_address(op, pick_address(op.size, 1'b1));
      stored_words.push_back({op.va[63:3], 3'd0});
      return op;
    endfunction

    function prog_op_t random_fence();
      prog_op_t op;
      op = blank_op(KIND_FENCE);
      op.pred = FENCE_SET_WIDTH'($urandom_range(15));
      op.succ = FENCE_SET_WIDTH'($urandom_range(15));
      op.tso = chance(10);
      if (chance(15)) begin
        op.kind = KIND_FENCE_I;
        op.pred = '0;
        op.succ = '0;
        op.tso  = 1'b0;
      end else if (op.tso) begin
        op.pred = 4'b0011;
        op.succ = 4'b0011;
      end
      return op;
    endfunction

    function prog_op_t sfence_op(bit give_address, logic [VA_WIDTH-1:0] va, bit give_asid);
      prog_op_t op;
      op = blank_op(KIND_SFENCE);
      op.pred = {2'b00, give_asid, give_address};
      op.base = give_address ? va : '0;
      op.va = op.base;
      op.data = give_asid ? XLEN'(ctx.asid) : '0;
      return op;
    endfunction

    function void build_random(int count);
      int roll;
      for (int i = 0; i < count; i++) begin
        roll = urange(0, 99);
        if (roll < knobs.store_pct) ops.push_back(random_store());
        else if (roll < knobs.store_pct + knobs.fence_pct) ops.push_back(random_fence());
        else if (roll < knobs.store_pct + knobs.fence_pct + knobs.sfence_pct) begin
          ops.push_back(sfence_op(chance(50), good_lines[urange(0, good_lines.size()-1)], chance(50)
                        ));
        end else ops.push_back(random_load());
      end
    endfunction

    // Every size and alignment within one doubleword, plus crossing cases
    function void build_sizes();
      logic [VA_WIDTH-1:0] line;
      prog_op_t op;
      bit stores;
      stores = knobs.test == "store_sizes";
      for (int round = 0; round < 4; round++) begin
        line = good_lines[urange(0, good_lines.size()-1)];
        for (int size = 0; size < 4; size++) begin
          for (int offset = 0; offset < 8; offset++) begin
            if (stores) begin
              op = blank_op(KIND_STORE);
              op.size = mem_size_e'(size);
              op.data = {$urandom, $urandom};
              set_address(op, line + VA_WIDTH'(offset));
              stored_words.push_back({op.va[63:3], 3'd0});
              ops.push_back(op);
            end
            for (int sign = 0; sign < 2; sign++) begin
              op = blank_op(KIND_LOAD);
              op.size = mem_size_e'(size);
              op.is_unsigned = sign == 1;
              set_address(op, line + VA_WIDTH'(offset));
              ops.push_back(op);
            end
          end
        end
      end
    endfunction

    // Two virtual pages that differ in VA bit 12 map one physical page
    function void build_alias();
      logic [VA_WIDTH-1:0] even_va;
      logic [VA_WIDTH-1:0] odd_va;
      logic [PA_WIDTH-1:0] pa;
      prog_op_t op;
      int line;
      int offset;
      bit stores;
      stores = knobs.test == "store_alias";
      even_va = DATA_VA + 64'h10_0000;
      odd_va = DATA_VA + 64'h10_3000;
      pa = data_page[3];
      if (translating()) begin
        tables.map(even_va, pa, 0, FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00));
        tables.map(odd_va, pa, 0, FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00));
      end
      for (int i = 0; i < knobs.ops; i++) begin
        line = urange(0, 5);
        if (stores && chance(35)) begin
          op = blank_op(KIND_STORE);
          op.size = mem_size_e'($urandom_range(3));
          op.data = {$urandom, $urandom};
        end else begin
          op = blank_op(KIND_LOAD);
          op.size = mem_size_e'($urandom_range(3));
        end
        offset = line * 64 + urange(0, 7) / size_bytes(op.size) * size_bytes(op.size);
        set_address(op, (chance(50) ? even_va : odd_va) + VA_WIDTH'(offset));
        if (op.kind == KIND_STORE) stored_words.push_back({op.va[63:3], 3'd0});
        ops.push_back(op);
      end
    endfunction

    function prog_op_t isolated_load(logic [VA_WIDTH-1:0] va, int pipe, int tag);
      prog_op_t op;
      op = blank_op(KIND_LOAD);
      op.operand_delay = 0;
      set_address(op, va);
      op.barrier = 1'b1;
      op.pipe = pipe;
      op.measure = tag;
      return op;
    endfunction

    // Warm lines, then time lone loads on hits and on colliding partial tags
    function void build_latency();
      logic [VA_WIDTH-1:0] hot;
      logic [VA_WIDTH-1:0] first;
      logic [VA_WIDTH-1:0] second;
      logic [PA_WIDTH-1:0] pa_second;
      hot = good_lines[0];
      first = DATA_VA + 64'h0000_0140;
      second = first ^ 64'h2000_2000;
      pa_second = DATA_BASE + 56'h20_0000;
      if (translating())
        tables.map({second[63:12], 12'd0}, pa_second, 0,
                   FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00));
      else second = VA_WIDTH'(pa_second) + 64'h140;
      touched_lines.push_back(pa_second + 56'h140);
      if (!translating()) first = VA_WIDTH'(data_page[0]) + 64'h140;
      ops.push_back(isolated_load(hot, -1, 0));
      ops.push_back(isolated_load(first, -1, 0));
      ops.push_back(isolated_load(second, -1, 0));
      for (int i = 0; i < 8; i++) begin
        ops.push_back(isolated_load(hot, i % 2, 1));
        ops.push_back(isolated_load(first, i % 2, 2));
        ops.push_back(isolated_load(second, i % 2, 2));
      end
      build_forward_timing();
    endfunction

    // Two resident lines in one bank, loaded on both pipes in one cycle
    function void build_bank_pairs();
      logic [VA_WIDTH-1:0] first;
      logic [VA_WIDTH-1:0] second;
      prog_op_t op;
      for (int round = 0; round < 12; round++) begin
        first  = good_lines[urange(0, knobs.lines-1)] + VA_WIDTH'(8 * urange(0, 7));
        second = round % 2 == 0 ? first ^ 64'h40 : first;
        ops.push_back(isolated_load(first, -1, 0));
        ops.push_back(isolated_load(second, -1, 0));
        op = isolated_load(first, 0, round % 2 == 0 ? 8 : 10);
        op.operand_delay = 3;
        ops.push_back(op);
        op = blank_op(KIND_LOAD);
        set_address(op, second);
        op.pipe = 1;
        op.issue_gap = 0;
        op.measure = round % 2 == 0 ? 9 : 11;
        ops.push_back(op);
      end
    endfunction

    // A load on the mispredict path, then loads of its bank in other sets issued two to four
    // cycles later, as a pair on both pipes in one cycle or as a lone load on the other pipe.
    // With the way predictor on, the lead alternates between two lines of one set whose partial
    // tags collide, as in the latency scenario, so that one of the two mispredicts, and a lone
    // load two cycles behind reads its bank in the cycle of the lead's second read.
    function void build_mispredict_bank();
      logic [VA_WIDTH-1:0] base;
      logic [VA_WIDTH-1:0] twin;
      logic [VA_WIDTH-1:0] lead;
      logic [VA_WIDTH-1:0] first;
      logic [VA_WIDTH-1:0] second;
      logic [PA_WIDTH-1:0] twin_pa;
      prog_op_t op;
      bit predicted;
      int step;
      int lead_pipe;
      int gap;
      predicted = knobs.waypred_off == 0;
      base = DATA_VA + 64'h0000_0140;
      twin = base ^ 64'h2000_2000;
      if (predicted) begin
        if (!translating()) $fatal(1, "%s with the way predictor on needs translation", knobs.test);
        twin_pa = DATA_BASE + 56'h20_0000;
        tables.map({twin[63:12], 12'd0}, twin_pa, 0,
                   FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00));
        for (int line = 4; line < 8; line++)
        touched_lines.push_back(twin_pa + PA_WIDTH'(64 * line));
      end

      for (int round = 0; round < knobs.rounds; round++) begin
        step = predicted ? round / 2 : round;
        lead_pipe = (step / 4) % 2;
        gap = step % 4 inside {0, 2} ? 2 : (step % 4 == 1 ? 3 : 4);
        if (predicted) begin
          lead = round % 2 == 0 ? base : twin;
          ops.push_back(isolated_load(base, -1, 0));
          ops.push_back(isolated_load(twin, -1, 0));
        end else begin
          lead = good_lines[urange(0, knobs.lines-1)] + VA_WIDTH'(8 * urange(0, 7));
          ops.push_back(isolated_load(lead, -1, 0));
        end
        first  = lead ^ 64'h40;
        second = lead ^ 64'h80;
        ops.push_back(isolated_load(first, -1, 0));
        ops.push_back(isolated_load(second, -1, 0));

        op = isolated_load(lead, lead_pipe, predicted ? 2 : 4);
        op.operand_delay = 3;
        ops.push_back(op);

        // Issue one load on the other pipe, or a pair on both pipes in one cycle, pipe 0 first
        op = blank_op(KIND_LOAD);
        set_address(op, first);
        op.issue_gap = gap;
        if (step % 4 == 2) begin
          op.pipe = 1 - lead_pipe;
          ops.push_back(op);
          continue;
        end
        op.pipe = 0;
        ops.push_back(op);
        op = blank_op(KIND_LOAD);
        set_address(op, second);
        op.pipe = 1;
        op.issue_gap = 0;
        ops.push_back(op);
      end
    endfunction

    // A store held in the SQ behind a slow load, then a fully forwarded load
    function void build_forward_timing();
      prog_op_t op;
      logic [VA_WIDTH-1:0] slow;
      logic [VA_WIDTH-1:0] target;
      slow   = good_lines[0];
      target = good_lines[good_lines.size()>1?1 : 0] + 64'h18;
      ops.push_back(isolated_load(target, -1, 0));
      op = blank_op(KIND_LOAD);
      set_address(op, slow);
      op.barrier = 1'b1;
      op.operand_delay = 40;
      ops.push_back(op);
      op = blank_op(KIND_STORE);
      set_address(op, target);
      op.data = {$urandom, $urandom};
      op.operand_delay = 0;
      op.data_delay = 0;
      stored_words.push_back(target);
      ops.push_back(op);
      op = blank_op(KIND_LOAD);
      set_address(op, target);
      op.operand_delay = 15;
      op.measure = 3;
      ops.push_back(op);
    endfunction

    // A mispredicting hit followed one cycle later on its pipe by a forwarded or faulting load
    function void build_mispredict_follow();
      prog_op_t op;
      logic [VA_WIDTH-1:0] hit_line;
      logic [VA_WIDTH-1:0] target;
      logic [VA_WIDTH-1:0] follower;
      for (int round = 0; round < 6; round++) begin
        hit_line = good_lines[urange(0, good_lines.size()-1)];
        target   = good_lines[urange(0, good_lines.size()-1)] + 64'h20;
        ops.push_back(isolated_load(hit_line, -1, 0));
        op = blank_op(KIND_LOAD);
        set_address(op, good_lines[0]);
        op.barrier = 1'b1;
        op.operand_delay = 40;
        ops.push_back(op);
        op = blank_op(KIND_STORE);
        set_address(op, target);
        op.data = {$urandom, $urandom};
        op.operand_delay = 0;
        op.data_delay = 0;
        stored_words.push_back(target);
        ops.push_back(op);
        op = blank_op(KIND_LOAD);
        set_address(op, hit_line + 64'h8);
        op.operand_delay = 14;
        op.pipe = round % 2;
        op.measure = 4;
        ops.push_back(op);
        if (knobs.test == "mispredict_fault") begin
          follower = translating() ? (DATA_VA ^ 64'h0004_0000_0000_0000) : 64'h0100_0000_0000_0000;
        end else follower = target;
        op = blank_op(KIND_LOAD);
        set_address(op, follower);
        op.pipe = round % 2;
        op.issue_gap = 1;
        op.measure = 5;
        ops.push_back(op);
      end
    endfunction

    // Remap a page through its PTE, fence, and load through it again
    function void build_sfence();
      logic [VA_WIDTH-1:0] page_va;
      logic [PA_WIDTH-1:0] new_pa;
      logic [PA_WIDTH-1:0] pte_pa;
      prog_op_t op;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      for (int round = 0; round < 4; round++) begin
        page_va = DATA_VA + VA_WIDTH'(4096 * (8 + round));
        new_pa  = DATA_BASE + 56'h30_0000 + PA_WIDTH'(round * 4096);
        pte_pa  = tables.pte_address(page_va, 0);
        for (int line = 0; line < 64; line++)
        touched_lines.push_back(new_pa + PA_WIDTH'(line * 64));

        // Warm the old translation unless the L2 TLB is primed instead
        if (knobs.test == "sfence_stale_l2tlb") prime_vpns.push_back(page_va);
        else if (knobs.test == "sfence_younger")
          ops.push_back(isolated_load(page_va + 64'h40, -1, 0));

        op = blank_op(KIND_STORE);
        set_address(op, TABLE_VA + VA_WIDTH'(pte_pa - TABLE_BASE));
        op.data = tables.make_pte(PPN_WIDTH'(new_pa >> 12),
                                  FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00));
        op.pte_store = 1'b1;
        op.operand_delay = 0;
        op.data_delay = 0;
        ops.push_back(op);
        ops.push_back(sfence_op(round % 2 == 0, page_va, round >= 2));
        for (int i = 0; i < 3; i++) begin
          op = blank_op(KIND_LOAD);
          op.operand_delay = knobs.test == "sfence_stale_l2tlb" ? urange(30, 90) : 0;
          set_address(op, page_va + VA_WIDTH'(64 * i + 8 * urange(0, 7)));
          ops.push_back(op);
        end
        op = blank_op(KIND_STORE);
        set_address(op, page_va + 64'h88);
        op.data = {$urandom, $urandom};
        stored_words.push_back(op.va);
        ops.push_back(op);
        ops.push_back(random_load());
      end
      expect_stale_answer = knobs.test == "sfence_stale_l2tlb";
      expect_miss_across  = knobs.test == "sfence_miss_across";
    endfunction

    // Issue a store and a younger load of the same bytes a fixed distance apart
    function void build_distance();
      logic [VA_WIDTH-1:0] target;
      prog_op_t op;
      prog_op_t load;
      for (int round = 0; round < knobs.rounds; round++) begin
        target = good_lines[round%good_lines.size()] + VA_WIDTH'(8 * urange(0, 7));
        ops.push_back(isolated_load(target, -1, 0));

        op = blank_op(KIND_STORE);
        set_address(op, target);
        op.data = {$urandom, $urandom};
        op.barrier = 1'b1;
        op.data_delay = knobs.data_ready != 0 ? 0 : 40;
        op.operand_delay = knobs.data_ready != 0 ? 3 : 0;
        if (knobs.distance <= 0) begin
          op.gap_from_next = 1'b1;
          op.issue_gap = -knobs.distance;
        end
        stored_words.push_back(target);
        ops.push_back(op);

        load = blank_op(KIND_LOAD);
        load.pipe = knobs.pipe;
        if (round % 2 == 1) begin
          load.size = SIZE_WORD;
          load.is_unsigned = chance(50);
          set_address(load, target + VA_WIDTH'(4 * urange(0, 1)));
        end else set_address(load, target);
        if (knobs.distance > 0) load.issue_gap = knobs.distance;
        else load.operand_delay = knobs.data_ready != 0 ? 4 : 0;
        ops.push_back(load);
      end
    endfunction

    // Load more lines than there are MSHRs in bursts, several loads a line, with stores between
    function void build_handover();
      logic [VA_WIDTH-1:0] group[$];
      prog_op_t burst[$];
      prog_op_t op;
      int group_size;
      int pick;
      group_size = 2 * knobs.mshrs < good_lines.size() ? 2 * knobs.mshrs : good_lines.size();
      for (int round = 0; round < knobs.rounds; round++) begin
        group.delete();
        burst.delete();
        for (int i = 0; i < group_size; i++)
        group.push_back(good_lines[urange(0, good_lines.size()-1)]);
        foreach (group[i]) begin
          for (int copy = 0; copy < 3; copy++) begin
            op = blank_op(KIND_LOAD);
            op.size = mem_size_e'($urandom_range(3));
            op.is_unsigned = chance(50);
            set_address(op, group[i] + VA_WIDTH'(8 * urange(0, 7)));
            burst.push_back(op);
          end
        end
        for (int i = burst.size() - 1; i > 0; i--) begin
          pick = urange(0, i);
          op = burst[i];
          burst[i] = burst[pick];
          burst[pick] = op;
        end
        foreach (burst[i]) begin
          ops.push_back(burst[i]);
          if (i % 5 == 4) begin
            op = blank_op(KIND_STORE);
            op.size = mem_size_e'($urandom_range(3));
            op.data = {$urandom, $urandom};
            set_address(op, group[urange(0, group.size()-1)] + VA_WIDTH'(8 * urange(0, 7)));
            stored_words.push_back({op.va[63:3], 3'd0});
            ops.push_back(op);
          end
        end
      end
    endfunction

    function bit canonical(logic [VA_WIDTH-1:0] va);
      if (ctx.mode == SATP_MODE_SV48) return va[63:47] == {17{va[47]}};
      return va[63:38] == {26{va[38]}};
    endfunction

    // A slow load holds the head while a younger load walks to a faulting page
    function void build_fault_flush();
      logic [VA_WIDTH-1:0] walk_faults[$];
      walk_result_t walked;
      prog_op_t op;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);

      // Keep the lines whose walk itself faults
      foreach (fault_lines[i]) begin
        if (!canonical(fault_lines[i])) continue;
        walked = tables.walk(fault_lines[i][63:12]);
        if (walked.page_fault || walked.access_fault) walk_faults.push_back(fault_lines[i]);
      end
      if (walk_faults.size() == 0) $fatal(1, "%s found no page whose walk faults", knobs.test);

      for (int round = 0; round < knobs.rounds; round++) begin
        op = blank_op(KIND_LOAD);
        set_address(op, good_lines[urange(0, good_lines.size()-1)]);
        op.operand_delay = urange(30, 60);
        op.barrier = 1'b1;
        ops.push_back(op);

        op = blank_op(KIND_LOAD);
        op.operand_delay = 0;
        set_address(op, walk_faults[round%walk_faults.size()] + VA_WIDTH'(8 * urange(0, 7)));
        ops.push_back(op);

        for (int i = 0; i < 2; i++) begin
          op = blank_op(KIND_LOAD);
          set_address(op, good_lines[urange(0, good_lines.size()-1)] + VA_WIDTH'(8 * urange(0, 7)));
          ops.push_back(op);
        end
      end
    endfunction

    // Map each of several physical pages under two names that differ in VA bit 12, and load
    // more lines than there are MSHRs in bursts through both names, with stores between
    function void build_alias_handover();
      logic [VA_WIDTH-1:0] alias_base;
      logic [VA_WIDTH-1:0] even_lines[$];
      logic [VA_WIDTH-1:0] group[$];
      prog_op_t burst[$];
      prog_op_t op;
      logic [VA_WIDTH-1:0] name;
      int pages;
      int group_size;
      int pick;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      alias_base = DATA_VA + 64'h20_0000;
      pages = knobs.lines < DATA_PAGES ? knobs.lines : DATA_PAGES;
      for (int page = 0; page < pages; page++) begin
        name = alias_base + VA_WIDTH'(page * 8192);
        tables.map(name, data_page[page], 0, FLAGS_RW | (ctx.priv == PRIV_U ? 8'h10 : 8'h00));
        tables.map(name + 64'h1000, data_page[page], 0,
                   FLAGS_RW | (ctx.priv == PRIV_U ? 8'h10 : 8'h00));
        for (int line = 0; line < (knobs.set_focus > 0 ? knobs.set_focus : 64); line++)
        even_lines.push_back(name + VA_WIDTH'(line * 64));
      end

      group_size = 2 * knobs.mshrs < even_lines.size() ? 2 * knobs.mshrs : even_lines.size();
      for (int round = 0; round < knobs.rounds; round++) begin
        group.delete();
        burst.delete();
        for (int i = 0; i < group_size; i++)
        group.push_back(even_lines[urange(0, even_lines.size()-1)]);
        foreach (group[i]) begin
          for (int copy = 0; copy < 3; copy++) begin
            op = blank_op(KIND_LOAD);
            op.size = mem_size_e'($urandom_range(3));
            op.is_unsigned = chance(50);
            name = group[i] | (chance(50) ? 64'h1000 : 64'h0);
            set_address(op, name + VA_WIDTH'(8 * urange(0, 7)));
            burst.push_back(op);
          end
        end
        for (int i = burst.size() - 1; i > 0; i--) begin
          pick = urange(0, i);
          op = burst[i];
          burst[i] = burst[pick];
          burst[pick] = op;
        end
        foreach (burst[i]) begin
          ops.push_back(burst[i]);
          if (i % 5 == 4) begin
            op = blank_op(KIND_STORE);
            op.size = mem_size_e'($urandom_range(3));
            op.data = {$urandom, $urandom};
            name = group[urange(0, group.size()-1)] | (chance(50) ? 64'h1000 : 64'h0);
            set_address(op, name + VA_WIDTH'(8 * urange(0, 7)));
            stored_words.push_back({op.va[63:3], 3'd0});
            ops.push_back(op);
          end
        end
      end
    endfunction

    // Store narrow data to four lines of one page and load other lines of the same sets
    function void build_sb_snoop();
      int store_page;
      int conflict_pages[$];
      logic [VA_WIDTH-1:0] line_va;
      prog_op_t op;
      int roll;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      store_page = 2 * urange(0, DATA_PAGES / 2 - 1);
      for (int page = store_page % 2; page < DATA_PAGES; page += 2)
      if (page != store_page) conflict_pages.push_back(page);
      for (int line = 0; line < 4; line++) begin
        store_lines.push_back(data_page[store_page] + PA_WIDTH'(64 * line));
        foreach (conflict_pages[i])
        conflict_lines.push_back(data_page[conflict_pages[i]] + PA_WIDTH'(64 * line));
      end
      agent_base  = data_page[store_page];
      agent_lines = 4;

      for (int i = 0; i < knobs.ops; i++) begin
        roll = urange(0, 99);
        if (roll < 40) begin
          op = blank_op(KIND_STORE);
          roll = urange(0, 99);
          op.size = roll < 35 ? SIZE_BYTE : (roll < 70 ? SIZE_HALF : (roll < 85 ? SIZE_WORD : SIZE_DOUBLE));
          op.data = {$urandom, $urandom};
          line_va = DATA_VA + VA_WIDTH'(store_page * 4096 + 64 * urange(0, 3));
          set_address(op, line_va + VA_WIDTH'(8 * urange(0, 7) + urange(
                      0, 8 / size_bytes(op.size) - 1) * size_bytes(op.size)));
          stored_words.push_back({op.va[63:3], 3'd0});
        end else begin
          op = blank_op(KIND_LOAD);
          op.size = mem_size_e'($urandom_range(3));
          op.is_unsigned = chance(50);
          if (roll < 70) line_va = DATA_VA + VA_WIDTH'(store_page * 4096 + 64 * urange(0, 3));
          else begin
            line_va = DATA_VA + VA_WIDTH
                '(conflict_pages[urange(0, conflict_pages.size()-1)] * 4096 + 64 * urange(0, 3));
          end
          set_address(op, line_va + VA_WIDTH'(8 * urange(0, 7) + urange(
                      0, 8 / size_bytes(op.size) - 1) * size_bytes(op.size)));
        end
        ops.push_back(op);
      end
    endfunction

    // Store to a few lines, then fence, in rounds that rotate over eight groups of four lines
    // Each round waits for an empty ROB, so no younger store can reach a line before its snoop.
    function void build_fence_drain();
      int store_page;
      int group;
      int count;
      logic [VA_WIDTH-1:0] line_va;
      prog_op_t op;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      store_page = urange(0, DATA_PAGES - 1);
      for (int line = 0; line < 32; line++)
      store_lines.push_back(data_page[store_page] + PA_WIDTH'(64 * line));

      // Name the agent lines so that its snoops change no byte
      agent_base  = data_page[store_page];
      agent_lines = 32;

      for (int round = 0; round < knobs.rounds; round++) begin
        group = round % 8;
        count = urange(4, 10);

        // Store several sizes to the group
        for (int i = 0; i < count; i++) begin
          op = blank_op(KIND_STORE);
          op.size = mem_size_e'($urandom_range(3));
          op.data = {$urandom, $urandom};
          line_va = DATA_VA + VA_WIDTH'(store_page * 4096 + 64 * (4 * group + urange(0, 3)));
          set_address(op, line_va + VA_WIDTH'(8 * urange(0, 7) + urange(
                      0, 8 / size_bytes(op.size) - 1) * size_bytes(op.size)));
          op.barrier = i == 0;
          stored_words.push_back({op.va[63:3], 3'd0});
          ops.push_back(op);
        end

        // Pick the fence, with every fifth round a w,w control
        op = blank_op(KIND_FENCE);
        case (round % 5)
          0: begin
            op.pred = 4'b0011;
            op.succ = 4'b0011;
          end
          1: begin
            op.pred = 4'b0001;
            op.succ = 4'b0010;
          end
          2: begin
            op.pred = 4'b0001;
            op.succ = 4'b1000;
          end
          3: begin
            op.pred = 4'b0100;
            op.succ = 4'b0010;
          end
          default: begin
            op.pred = 4'b0001;
            op.succ = 4'b0001;
          end
        endcase
        ops.push_back(op);
      end
    endfunction

    // Sweep eight lines through each of two sets, storing to two of them
    function void build_evict_mix();
      logic [VA_WIDTH-1:0] set_lines[$];
      logic [VA_WIDTH-1:0] line_va;
      prog_op_t op;
      int pick;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      expect_evictions = 1'b1;

      for (int round = 0; round < knobs.rounds; round++) begin
        for (int set = 0; set < 2; set++) begin
          // Shuffle the even pages, which share the set index at one line offset
          set_lines.delete();
          for (int page = 0; page < 16; page += 2)
          set_lines.push_back(DATA_VA + VA_WIDTH'(page * 4096 + 64 * set));
          for (int i = set_lines.size() - 1; i > 0; i--) begin
            pick = urange(0, i);
            line_va = set_lines[i];
            set_lines[i] = set_lines[pick];
            set_lines[pick] = line_va;
          end

          // Load every line and store to the first two pages
          foreach (set_lines[i]) begin
            op = blank_op(KIND_LOAD);
            op.size = mem_size_e'($urandom_range(3));
            op.is_unsigned = chance(50);
            set_address(op, set_lines[i] + VA_WIDTH'(8 * urange(0, 7)));
            ops.push_back(op);
            if (set_lines[i] - DATA_VA < VA_WIDTH'(2 * 4096 + 128)) begin
              op = blank_op(KIND_STORE);
              op.size = SIZE_DOUBLE;
              op.data = {$urandom, $urandom};
              set_address(op, set_lines[i] + VA_WIDTH'(8 * urange(0, 7)));
              stored_words.push_back(op.va);
              ops.push_back(op);
            end
          end
        end

        // End the round with a fence that empties the store buffer
        op = blank_op(KIND_FENCE);
        op.pred = 4'b0001;
        op.succ = 4'b0010;
        ops.push_back(op);
      end
    endfunction

    // Weight sizes so that about one store in six is narrower than 32 bits
    function mem_size_e weighted_store_size();
      int roll;
      roll = urange(0, 11);
      return roll == 0 ? SIZE_BYTE : (roll == 1 ? SIZE_HALF : (roll < 7 ? SIZE_WORD : SIZE_DOUBLE));
    endfunction

    // Load each resident line once
    function void warm_lines(int count);
      prog_op_t op;
      for (int i = 0; i < count; i++) begin
        op = blank_op(KIND_LOAD);
        op.operand_delay = 0;
        set_address(op, good_lines[i]);
        ops.push_back(op);
      end
    endfunction

    // Mix four loads and one store over a list of lines, in random order and banks. The
    // resident trace makes every fifth operation a doubleword store.
    function void resident_mix(logic [VA_WIDTH-1:0] lines[$], int count, bit timed,
                               bit fixed_pattern);
      prog_op_t op;
      for (int i = 0; i < count; i++) begin
        if (fixed_pattern ? i % 5 == 4 : urange(0, 4) == 0) begin
          op = blank_op(KIND_STORE);
          op.size = fixed_pattern ? SIZE_DOUBLE : weighted_store_size();
          op.data = {$urandom, $urandom};
          op.data_delay = 0;
        end else begin
          op = blank_op(KIND_LOAD);
          op.size = SIZE_DOUBLE;
        end
        op.operand_delay = 0;
        set_address(op, lines[urange(0, lines.size()-1)] + VA_WIDTH'(8 * urange(0, 7) + urange(
                    0, 8 / size_bytes(op.size) - 1) * size_bytes(op.size)));
        if (op.kind == KIND_STORE) stored_words.push_back({op.va[63:3], 3'd0});
        op.timed   = timed;
        op.barrier = timed && i == 0;
        ops.push_back(op);
      end
    endfunction

    function void build_way_reads();
      knobs_t saved;
      warm_lines(good_lines.size());
      saved = knobs;
      knobs.test = "store_sizes";
      build_sizes();
      knobs = saved;
      resident_mix(good_lines, knobs.ops, 1'b0, 1'b0);
    endfunction

    // Take whole data pages, so that a set holds at most one line of each page
    function void pick_resident_lines();
      int order[DATA_PAGES];
      int pick;
      int swap;
      logic [VA_WIDTH-1:0] page_base;
      if (knobs.lines < 1 || knobs.lines > DATA_PAGES * 64)
        $fatal(1, "%s takes 1 to %0d lines, not %0d", knobs.test, DATA_PAGES * 64, knobs.lines);
      if (knobs.resident_base_mib > 0) begin
        place_resident_lines();
        return;
      end
      for (int i = 0; i < DATA_PAGES; i++) order[i] = i;
      for (int i = DATA_PAGES - 1; i > 0; i--) begin
        pick = urange(0, i);
        swap = order[i];
        order[i] = order[pick];
        order[pick] = swap;
      end
      for (int i = 0; i < knobs.lines; i++) begin
        page_base = translating() ? DATA_VA + VA_WIDTH'(order[i/64] * 4096) :
            VA_WIDTH'(data_page[order[i/64]]);
        resident_lines.push_back(page_base + VA_WIDTH'((i % 64) * 64));
      end
    endfunction

    // Pack the lines upward from a physical base and move line i up by (i mod regions) MiB, so
    // that the same sets fill evenly with lines whose tags differ
    function void place_resident_lines();
      logic [PA_WIDTH-1:0] line;
      int regions;
      if (translating())
        $fatal(1, "%s places its lines by physical address in bare mode only", knobs.test);
      regions = knobs.resident_regions > 0 ? knobs.resident_regions : 1;
      for (int i = 0; i < knobs.lines; i++) begin
        line = (PA_WIDTH'(knobs.resident_base_mib) << 20) + PA_WIDTH'(64 * i) +
            (PA_WIDTH'(i % regions) << 20);
        if (pma_class(line) != PMA_MEMORY)
          $fatal(1, "%s line %0d at %h is not cacheable memory", knobs.test, i, line);
        if (line >= TABLE_BASE && line < TABLE_LIMIT)
          $fatal(1, "%s line %0d at %h is in the page-table region", knobs.test, i, line);
        resident_lines.push_back(VA_WIDTH'(line));
        touched_lines.push_back(line);
      end
    endfunction

    // Warm the lines, then time the same mix with doubleword stores
    function void build_resident();
      prog_op_t op;
      pick_resident_lines();
      if (knobs.warm_slow != 0) begin
        foreach (resident_lines[i]) begin
          op = blank_op(KIND_LOAD);
          op.operand_delay = 0;
          set_address(op, resident_lines[i]);
          ops.push_back(op);
        end
      end
      resident_mix(resident_lines, knobs.warm_ops, 1'b0, 1'b1);
      resident_mix(resident_lines, knobs.ops, 1'b1, 1'b1);
    endfunction

    // Load one doubleword from each new line, after touching every page once
    function void build_streaming();
      prog_op_t op;
      int count;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      for (int page = 0; page < DATA_PAGES; page++) begin
        op = blank_op(KIND_LOAD);
        op.operand_delay = 0;
        set_address(op, DATA_VA + VA_WIDTH'(page * 4096 + 63 * 64));
        ops.push_back(op);
      end
      count = 0;
      for (int line = 0; line < 63 && count < knobs.ops; line++) begin
        for (int page = 0; page < DATA_PAGES && count < knobs.ops; page++) begin
          op = blank_op(KIND_LOAD);
          op.operand_delay = 0;
          op.timed = 1'b1;
          op.barrier = count == 0;
          set_address(op, DATA_VA + VA_WIDTH'(page * 4096 + line * 64 + 8 * urange(0, 7)));
          ops.push_back(op);
          count++;
        end
      end
    endfunction

    // Fill whole lines with doubleword stores, as a memset does, after touching every page once
    function void build_store_streaming();
      prog_op_t op;
      int count;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      for (int page = 0; page < DATA_PAGES; page++) begin
        op = blank_op(KIND_LOAD);
        op.operand_delay = 0;
        set_address(op, DATA_VA + VA_WIDTH'(page * 4096 + 63 * 64));
        ops.push_back(op);
      end
      count = 0;
      for (int line = 0; line < 63 && count < knobs.ops; line++) begin
        for (int page = 0; page < DATA_PAGES && count < knobs.ops; page++) begin
          for (int word = 0; word < 8; word++) begin
            op = blank_op(KIND_STORE);
            op.operand_delay = 0;
            op.data_delay = 0;
            op.data = {$urandom, $urandom};
            op.timed = 1'b1;
            op.barrier = count == 0 && word == 0;
            set_address(op, DATA_VA + VA_WIDTH'(page * 4096 + line * 64 + word * 8));
            stored_words.push_back({op.va[63:3], 3'd0});
            ops.push_back(op);
          end
          count++;
        end
      end
    endfunction

    // Loop a store whose data comes late and a load of its address
    function void build_slow_producer();
      logic [VA_WIDTH-1:0] target;
      prog_op_t op;
      target = good_lines[0] + 64'h28;
      ops.push_back(isolated_load(target, -1, 0));
      for (int round = 0; round < knobs.rounds; round++) begin
        op = blank_op(KIND_STORE);
        set_address(op, target);
        op.data = {$urandom, $urandom};
        op.operand_delay = 0;
        op.data_delay = 20;
        op.timed = 1'b1;
        op.barrier = round == 0;
        op.pc = CODE_BASE + 64'h200;
        ops.push_back(op);
        op = blank_op(KIND_LOAD);
        set_address(op, target);
        op.operand_delay = 0;
        op.timed = 1'b1;
        op.pc = CODE_BASE + 64'h204;
        ops.push_back(op);
      end
      stored_words.push_back(target);
    endfunction

    // Copy a run of doublewords between two page-aligned buffers
    function void copy_words(logic [VA_WIDTH-1:0] source, logic [VA_WIDTH-1:0] target, int words,
                             logic [VA_WIDTH-1:0] pc);
      prog_op_t op;
      for (int word = 0; word < words; word++) begin
        op = blank_op(KIND_LOAD);
        set_address(op, source + VA_WIDTH'(8 * word));
        op.timed = 1'b1;
        op.pc = pc;
        ops.push_back(op);
        op = blank_op(KIND_STORE);
        set_address(op, target + VA_WIDTH'(8 * word));
        op.data = {$urandom, $urandom};
        op.timed = 1'b1;
        op.pc = pc + 64'h4;
        ops.push_back(op);
        stored_words.push_back(target + VA_WIDTH'(8 * word));
      end
    endfunction

    // Copies between page-aligned buffers, and a stack frame saved, copied to a page-aligned
    // heap buffer and restored, so that loads follow older stores at their page offsets in
    // other pages
    localparam int CopyPages = 6;

    function void build_page_copy();
      logic [VA_WIDTH-1:0] frame;
      logic [VA_WIDTH-1:0] heap;
      logic [VA_WIDTH-1:0] source;
      logic [VA_WIDTH-1:0] target;
      prog_op_t op;
      int words;
      int first;
      int second;
      int timed_start;
      frame = DATA_VA + VA_WIDTH'(CopyPages * 4096);

      // Bring the first two lines of every buffer into the L1
      for (int page = 0; page <= CopyPages; page++) begin
        for (int line = 0; line < 2; line++) begin
          op = blank_op(KIND_LOAD);
          op.operand_delay = 0;
          set_address(op, DATA_VA + VA_WIDTH'(page * 4096 + line * 64));
          ops.push_back(op);
        end
      end
      timed_start = ops.size();
      for (int round = 0; round < knobs.rounds; round++) begin
        first  = urange(0, CopyPages - 1);
        second = urange(0, CopyPages - 2);
        if (second >= first) second++;
        source = DATA_VA + VA_WIDTH'(first * 4096);
        target = DATA_VA + VA_WIDTH'(second * 4096);
        words  = urange(8, 16);
        if (round % 2 == 0) begin
          copy_words(source, target, words, CODE_BASE + 64'h400);
          continue;
        end

        // Save the frame, copy it to the heap buffer, then restore it
        heap = target;
        for (int word = 0; word < 8; word++) begin
          op = blank_op(KIND_STORE);
          set_address(op, frame + VA_WIDTH'(8 * word));
          op.data = {$urandom, $urandom};
          op.timed = 1'b1;
          op.pc = CODE_BASE + 64'h440 + VA_WIDTH'(4 * word);
          ops.push_back(op);
          stored_words.push_back(frame + VA_WIDTH'(8 * word));
        end
        copy_words(frame, heap, 8, CODE_BASE + 64'h480);
        for (int word = 0; word < 8; word++) begin
          op = blank_op(KIND_LOAD);
          set_address(op, frame + VA_WIDTH'(8 * word));
          op.timed = 1'b1;
          op.pc = CODE_BASE + 64'h4c0 + VA_WIDTH'(4 * word);
          ops.push_back(op);
        end
      end

      // Time the rounds only, after the lines are in
      ops[timed_start].barrier = 1'b1;
    endfunction

    `include "flg_tb_workload_sh.svh"
    `include "flg_tb_race_work.svh"
    `include "flg_tb_sweep_work.svh"
    `include "flg_tb_flush_work.svh"
    `include "flg_tb_corner_work.svh"
    `include "flg_tb_coh_work.svh"

    // Read back every stored doubleword at the end
    function void build_readback();
      prog_op_t op;
      bit seen[logic [VA_WIDTH-1:0]];
      access_result_t unused;
      bit timed;
      timed = 1'b0;
      foreach (ops[i]) timed |= ops[i].timed;
      foreach (stored_words[i]) begin
        if (seen.exists(stored_words[i])) continue;
        seen[stored_words[i]] = 1'b1;
        op = blank_op(KIND_LOAD);
        op.operand_delay = urange(0, 3);
        set_address(op, stored_words[i]);

        // Keep the read-back out of the timed part
        op.barrier = timed && seen.size() == 1;
        ops.push_back(op);
      end
    endfunction
  endclass

  // Shared state of one run
  class flg_tb_env;
    knobs_t knobs;
    flg_workload workload;
    flg_ref_model reference;
    flg_page_tables tables;
    int errors;
    int error_prints;
    longint cycle;

    function new(knobs_t knobs_in);
      knobs = knobs_in;
      workload = new(knobs);
      workload.build();
      tables = workload.tables;
      reference = new(tables, workload.ctx);
      workload.configure_reference(reference);
      for (logic [PA_WIDTH-1:0] pa = TABLE_BASE; pa < tables.next_table; pa += 64) begin
        workload.touched_lines.push_back(pa);
      end
      foreach (tables.ptes[pa]) begin
        for (int i = 0; i < 8; i++)
        reference.write_byte(pa + PA_WIDTH'(i), tables.ptes[pa][8*i+:8]);
      end
    endfunction

    function void error(string text);
      errors++;
      if (error_prints < 20) $display("[%0d] ERROR %s", cycle, text);
      else if (error_prints == 20) $display("[%0d] ERROR (further errors not printed)", cycle);
      error_prints++;
    endfunction
  endclass

  flg_tb_env env;

endpackage
