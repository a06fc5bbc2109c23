// Single-hart scenarios: split, PMA, uncached, PMP, dependence predictor and filters

    csr_access_t csr_setup[$];
    csr_access_t csr_program[$];
    int csr_groups;
    logic [PA_WIDTH-1:0] quiet_lines[$];
    logic [PA_WIDTH-1:0] filter_lines[$];
    logic [PA_WIDTH-1:0] error_base_override = '0;
    logic [PA_WIDTH-1:0] error_limit_override = '0;
    int split_pct;
    int io_pct;
    int nc_pct;
    int io_errors;
    int mprv;
    int mpp;
    int mdp_off;
    int pmp_shadow;
    int mdp_rounds;
    int filter_agent;
    int expect_pair_rounds;
    int expect_ordering_rounds;
    int expect_covered_rounds;
  string mdp_case;
  localparam int MdpTrainRounds = 4;
  localparam int MdpClearWaitDelay = 1300;
  localparam int MdpChainDelay = 70;
  localparam int MdpClearWaitFill = 4;
  localparam logic [VA_WIDTH-1:0] MdpStoreA = CODE_BASE + 64'h300;
  localparam logic [VA_WIDTH-1:0] MdpStoreB = CODE_BASE + 64'h340;
  localparam logic [VA_WIDTH-1:0] MdpLoadA = CODE_BASE + 64'h380;
  localparam logic [VA_WIDTH-1:0] MdpLoadB = CODE_BASE + 64'h384;
  int mdp_interval;
  int mdp_write_round;
  int mdp_model;
  logic [PA_WIDTH-1:0] once_lines[$];
  string reset_first;
  int filter_race;
  int snoop_limit;
  int snoop_idle_lines;
  int sb_store_lines;
  int sb_held_pct;
  logic [PA_WIDTH-1:0] held_lines[$];
  logic [VA_WIDTH-1:0] probe_io_line;

    function void read_singlehart_knobs();
      split_pct = 60;
      io_pct = 30;
      nc_pct = 15;
      mpp = 1;
      mdp_rounds = 40;
      void'($value$plusargs("split_pct=%d", split_pct));
      void'($value$plusargs("io_pct=%d", io_pct));
      void'($value$plusargs("nc_pct=%d", nc_pct));
      void'($value$plusargs("io_errors=%d", io_errors));
      void'($value$plusargs("mprv=%d", mprv));
      void'($value$plusargs("mpp=%d", mpp));
      void'($value$plusargs("mdp_off=%d", mdp_off));
      void'($value$plusargs("pmp_shadow=%d", pmp_shadow));
      void'($value$plusargs("filter_agent=%d", filter_agent));
      mdp_case = "train";
      void'($value$plusargs("mdp_case=%s", mdp_case));
      void'($value$plusargs("mdp_interval=%d", mdp_interval));
      mdp_write_round = -1;
      void'($value$plusargs("mdp_write_round=%d", mdp_write_round));
      void'($value$plusargs("mdp_model=%d", mdp_model));
      reset_first = "";
      void'($value$plusargs("filter_race=%d", filter_race));
      void'($value$plusargs("snoop_limit=%d", snoop_limit));
      void'($value$plusargs("snoop_idle_lines=%d", snoop_idle_lines));
      void'($value$plusargs("sb_store_lines=%d", sb_store_lines));
      void'($value$plusargs("sb_held_pct=%d", sb_held_pct));
      void'($value$plusargs("reset_first=%s", reset_first));
      ctx.mprv = mprv != 0;
      ctx.mpp  = PRIV_WIDTH'(mpp);
    endfunction

    function bit singlehart_scenario();
      return knobs.test inside {"split_random", "split_page_fault", "split_banks", "io_mix",
                                "pma_map", "pmp_modes", "pmp_rewrite", "pmp_warl",
                                "mdp_producer", "mdp_clear", "filter_snoops", "atomic_pma",
                                "mdp_directed", "split_alias_directed", "split_forward",
                                "inval_window"};
    endfunction

    function void build_singlehart();
      case (knobs.test)
        "split_random": build_split_random();
        "split_page_fault": build_split_page_fault();
        "split_banks": build_split_banks();
        "split_forward": build_split_forward();
        "io_mix": build_io_mix();
        "pma_map": build_pma_map();
        "pmp_modes": build_pmp_modes();
        "pmp_rewrite": build_pmp_rewrite();
        "pmp_warl": build_pmp_warl();
        "mdp_producer", "mdp_clear": build_mdp();
        "mdp_directed": build_mdp_directed();
        "split_alias_directed": build_split_alias_directed();
        "filter_snoops": build_filter_snoops();
        "atomic_pma": build_atomic_pma();
        "inval_window": build_inval_window();
        default: ;
      endcase
    endfunction

    // Hand the reference model the error range of the scenario
    function void configure_reference(flg_ref_model reference);
      if (error_limit_override == 0) return;
      reference.error_base  = error_base_override;
      reference.error_limit = error_limit_override;
    endfunction

    // Read back no word of a quiet line, because only faulting accesses may name it
    function void drop_quiet_words();
      flg_ref_model probe;
      access_result_t part;
      bit quiet;
      probe = new(tables, ctx);
      for (int i = stored_words.size() - 1; i >= 0; i--) begin
        part  = probe.translate(stored_words[i], 1'b0);
        quiet = part.fault;
        foreach (quiet_lines[q]) quiet |= {part.pa[PA_WIDTH-1:6], 6'd0} == quiet_lines[q];
        if (quiet) stored_words.delete(i);
      end
    endfunction

    // Give each static operation its own PC unless a loop gave it one, and load every
    // line that the second part of a split access reaches
    function void finish_singlehart();
      flg_ref_model probe;
      access_result_t part;
      logic [VA_WIDTH-1:0] second;
      if (pmp_self_test() != 0) $fatal(1, "the PMP reference model fails its own cases");
      if (mdp_off != 0 && !(knobs.test inside {"mdp_clear", "mdp_directed"}))
        add_csr(csr_setup, CSR_LSU_CTRL, 1'b1, lsuctrl_value(CTRL_MDP_CLEAR_RESET, 1'b0));
      if (reset_first == "uncached") probe_io_line = uncached_line(IO_PAGE, 1);
      if (reset_first inside {"store", "atomic"} && stored_words.size() == 0)
        $fatal(1, "reset_first=%s needs stored words", reset_first);
      probe = new(tables, ctx);
      foreach (ops[i]) begin
        if (ops[i].pc == 0) ops[i].pc = CODE_BASE + VA_WIDTH'(4 * i);
        if (ops[i].csr_group != 0 || !(ops[i].kind inside {KIND_LOAD, KIND_STORE})) continue;
        if (int'(ops[i].va[2:0]) + size_bytes(ops[i].size) <= 8) continue;
        second = {ops[i].va[63:3], 3'd0} + 64'd8;
        part = probe.translate(second, ops[i].kind == KIND_STORE);
        if (!part.fault) touched_lines.push_back({part.pa[PA_WIDTH-1:6], 6'd0});
      end
    endfunction

    function void add_csr(ref csr_access_t list[$], input logic [CSR_ADDR_WIDTH-1:0] addr,
                          input bit write, input logic [XLEN-1:0] data, input int group = 0);
      csr_access_t access;
      access.group = group;
      access.addr = addr;
      access.write = write;
      access.data = data;
      list.push_back(access);
    endfunction

    // Start a CSR instruction in the program, whose accesses follow with add_csr
    function int add_csr_op();
      prog_op_t op;
      op = blank_op(KIND_FENCE);
      csr_groups++;
      op.csr_group = csr_groups;
      ops.push_back(op);
      return csr_groups;
    endfunction

    function logic [XLEN-1:0] napot(logic [PA_WIDTH-1:0] base, int bytes);
      return XLEN'(base >> 2) | XLEN'((bytes >> 3) - 1);
    endfunction

    function void open_pmp(ref csr_access_t list[$]);
      add_csr(list, CSR_PMPADDR0 + 12'd15, 1'b1, 64'hFFFF_FFFF_FFFF_FFFF);
      add_csr(list, CSR_PMPCFG2, 1'b1, 64'h1F00_0000_0000_0000);
    endfunction

    function prog_op_t access_op(bit is_store, mem_size_e size, logic [VA_WIDTH-1:0] va);
      prog_op_t op;
      op = blank_op(is_store ? KIND_STORE : KIND_LOAD);
      op.size = size;
      op.is_unsigned = !is_store && size != SIZE_DOUBLE && chance(50);
      op.data = {$urandom, $urandom};
      set_address(op, va);
      return op;
    endfunction

    function void push_access(bit is_store, mem_size_e size, logic [VA_WIDTH-1:0] va);
      ops.push_back(access_op(is_store, size, va));
      if (is_store) begin
        stored_words.push_back({va[63:3], 3'd0});
        if (int'(va[2:0]) + size_bytes(size) > 8) stored_words.push_back({va[63:3], 3'd0} + 64'd8);
      end
    endfunction

    function mem_size_e wide_size();
      return mem_size_e'(urange(1, 3));
    endfunction

    // Offset in a line of an access that crosses a doubleword, or one that does not
    function int line_offset(int bytes, bit crossing);
      if (crossing && bytes > 1) return 8 * urange(0, 7) + urange(9 - bytes, 7);
      return 8 * urange(0, 7) + urange(0, 8 - bytes);
    endfunction

    // Random accesses of every size and offset, many of them crossing words, lines and pages
    function void build_split_random();
      logic [VA_WIDTH-1:0] page_ends[$];
      logic [VA_WIDTH-1:0] line;
      mem_size_e size;
      int page;

      // Sweep every size and offset across a word, a line and a page
      for (int page_end = 0; page_end < 3; page_end++) begin
        page = page_end == 2 ? DATA_PAGES - 1 : urange(0, DATA_PAGES - 2);
        line = translating() ? DATA_VA + VA_WIDTH'(page * 4096) : VA_WIDTH'(data_page[page]);
        line += VA_WIDTH'(page_end == 0 ? 64 * urange(0, 62) : 63 * 64);
        page_ends.push_back(line);
        for (int s = 1; s < 4; s++) begin
          for (int offset = 8 - size_bytes(mem_size_e'(s)) + 1; offset < 8; offset++) begin
            for (int store = 0; store < 2; store++)
            push_access(store == 1, mem_size_e'(s), line + VA_WIDTH'(page_end == 0 ? 8 * urange(
                        0, 6) + offset : 56 + offset));
          end
        end
      end

      for (int i = 0; i < knobs.ops; i++) begin
        size = chance(10) ? SIZE_BYTE : wide_size();
        line = chance(25) ? page_ends[urange(0, page_ends.size()-1)] :
            good_lines[urange(0, good_lines.size()-1)];
        push_access(chance(knobs.store_pct), size, line + VA_WIDTH'(line_offset(
                    size_bytes(size), chance(split_pct))));
      end
    endfunction

    // Pages in pairs, the second or first of each pair faulting in its own way
    function void build_split_page_fault();
      logic [PTE_FLAGS_WIDTH-1:0] flags;
      logic [VA_WIDTH-1:0] boundary;
      logic [PA_WIDTH-1:0] pa;
      bit quiet;
      bit stores_only;
      bit loads_only;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      flags = FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00);

      // Pair 0: second page unmapped. Pair 1: second page with A clear. Pair 2: second page
      // denied by the PMP. Pair 3: second page in I/O. Pair 4: second page read-only, stores.
      // Pair 5: first page unmapped. Pair 6: both mapped to separate frames. Pair 7: second
      // page read-only, loads.
      for (int pair = 0; pair < 8; pair++) begin
        pa = SPLIT_PAGES + PA_WIDTH'(2 * pair * 4096);
        if (pair != 5) tables.map(SPLIT_VA + VA_WIDTH'(2 * pair * 4096), pa, 0, flags);
        case (pair)
          1: tables.map(SPLIT_VA + VA_WIDTH'(3 * 4096), pa + 56'h1000, 0, flags & ~8'h40);
          2: tables.map(SPLIT_VA + VA_WIDTH'(5 * 4096), pa + 56'h1000, 0, flags);
          3: tables.map(SPLIT_VA + VA_WIDTH'(7 * 4096), IO_PAGE, 0, flags);
          4: tables.map(SPLIT_VA + VA_WIDTH'(9 * 4096), pa + 56'h1000, 0, flags & ~8'h04);
          5: tables.map(SPLIT_VA + VA_WIDTH'(11 * 4096), pa + 56'h1000, 0, flags);
          6: tables.map(SPLIT_VA + VA_WIDTH'(13 * 4096), SPLIT_PAGES + 56'h2_0000, 0, flags);
          7: tables.map(SPLIT_VA + VA_WIDTH'(15 * 4096), pa + 56'h1000, 0, flags & ~8'h04);
          default: ;
        endcase
      end
      touched_lines.push_back(SPLIT_PAGES + 56'hCFC0);
      touched_lines.push_back(SPLIT_PAGES + 56'h2_0000);
      touched_lines.push_back(SPLIT_PAGES + 56'hEFC0);
      touched_lines.push_back(SPLIT_PAGES + 56'hF000);

      // Deny the PMP frame of pair 2 with entry 0, and open the rest with entry 15
      add_csr(csr_setup, CSR_PMPADDR0, 1'b1, napot(SPLIT_PAGES + 56'h5000, 4096));
      add_csr(csr_setup, CSR_PMPCFG0, 1'b1, 64'h18);
      open_pmp(csr_setup);

      // The first-part lines of faulting pairs, and the frames behind their second parts,
      // may see no request
      for (int pair = 0; pair < 5; pair++)
      quiet_lines.push_back(SPLIT_PAGES + PA_WIDTH'(2 * pair * 4096 + 4032));
      quiet_lines.push_back(SPLIT_PAGES + 56'h3000);
      quiet_lines.push_back(SPLIT_PAGES + 56'h5000);
      quiet_lines.push_back(IO_PAGE);
      quiet_lines.push_back(SPLIT_PAGES + 56'h9000);

      for (int round = 0; round < knobs.rounds; round++) begin
        for (int pair = 0; pair < 8; pair++) begin
          boundary = SPLIT_VA + VA_WIDTH'((2 * pair + 1) * 4096);
          stores_only = pair == 4;
          loads_only = pair == 7;
          for (int s = 1; s < 4; s++) begin
            for (int store = 0; store < 2; store++) begin
              if ((store == 1 && loads_only) || (store == 0 && stores_only)) continue;
              push_access(store == 1, mem_size_e'(s),
                          boundary - VA_WIDTH'(urange(1, size_bytes(mem_size_e'(s)) - 1)));
            end
          end
        end
        ops.push_back(random_load());
      end
      drop_quiet_words();
    endfunction

    // Split loads that hit, meet a bank conflict on one part, or forward from two stores,
    // and split stores checked against younger loads
    function void build_split_banks();
      logic [VA_WIDTH-1:0] first;
      logic [VA_WIDTH-1:0] other;
      prog_op_t op;
      int word;
      if (good_lines.size() < 4) $fatal(1, "%s needs four lines", knobs.test);
      for (int i = 0; i < 4; i++) ops.push_back(isolated_load(good_lines[i], -1, 0));

      for (int round = 0; round < knobs.rounds; round++) begin
        first = good_lines[round%2];
        other = good_lines[2+round%2];
        word  = urange(0, 6);

        // A lone split load over two banks of a resident line
        op = isolated_load(first + VA_WIDTH'(8 * word + urange(1, 7)), round % 2, 0);
        op.check_kind = CHECK_SPLIT_HIT;
        ops.push_back(op);

        // A split load on one pipe and a load of the same bank in another set on the other
        // pipe, in the cycle of the first part or of the second
        op = isolated_load(first + VA_WIDTH'(8 * word + urange(1, 7)), round % 3 == 2 ? 1 : 0, 0);
        op.operand_delay = 3;
        ops.push_back(op);
        op = blank_op(KIND_LOAD);
        case (round % 3)
          0: begin
            set_address(op, other + VA_WIDTH'(8 * word));
            op.pipe = 1;
            op.issue_gap = 0;
          end
          1: begin
            set_address(op, other + VA_WIDTH'(8 * word + 8));
            op.pipe = 1;
            op.issue_gap = 1;
          end
          default: begin
            set_address(op, other + VA_WIDTH'(8 * word + 8));
            op.pipe = 0;
            op.issue_gap = 1;
          end
        endcase
        op.check_kind = CHECK_PAIR;
        ops.push_back(op);
        expect_pair_rounds++;

        // Two stores, one to each word, then a split load over both
        for (int part = 0; part < 2; part++) begin
          op = blank_op(KIND_STORE);
          set_address(op, first + VA_WIDTH'(8 * (word + part)));
          op.data = {$urandom, $urandom};
          op.operand_delay = 0;
          op.data_delay = 0;
          op.barrier = part == 0;
          stored_words.push_back(op.va);
          ops.push_back(op);
        end
        op = blank_op(KIND_LOAD);
        op.size = wide_size();
        set_address(op, first + VA_WIDTH'(8 * word + 8 - urange(1, size_bytes(op.size) - 1)));
        op.operand_delay = 6;
        op.check_kind = CHECK_SPLIT_HIT;
        ops.push_back(op);

        // A slow split store and a younger load of one of its parts
        op = blank_op(KIND_STORE);
        op.size = wide_size();
        set_address(op, first + VA_WIDTH'(8 * word + 8 - urange(1, size_bytes(op.size) - 1)));
        op.data = {$urandom, $urandom};
        op.operand_delay = 25;
        op.data_delay = 0;
        op.barrier = 1'b1;
        stored_words.push_back({op.va[63:3], 3'd0});
        stored_words.push_back({op.va[63:3], 3'd0} + 64'd8);
        ops.push_back(op);
        op = blank_op(KIND_LOAD);
        set_address(op, first + VA_WIDTH'(8 * (word + round % 2)));
        op.operand_delay = 0;
        op.check_kind = CHECK_ORDERING;
        ops.push_back(op);
        expect_ordering_rounds++;

        // A slow store and a younger split load whose second part overlaps it
        op = blank_op(KIND_STORE);
        set_address(op, other + VA_WIDTH'(8 * word + 8));
        op.data = {$urandom, $urandom};
        op.operand_delay = 25;
        op.data_delay = 0;
        op.barrier = 1'b1;
        stored_words.push_back(op.va);
        ops.push_back(op);
        op = blank_op(KIND_LOAD);
        op.size = wide_size();
        set_address(op, other + VA_WIDTH'(8 * word + 8 - urange(1, size_bytes(op.size) - 1)));
        op.operand_delay = 0;
        op.check_kind = CHECK_ORDERING;
        ops.push_back(op);
        expect_ordering_rounds++;
      end
    endfunction

    // Split stores across a word, a line or a page, with younger loads of their bytes issued
    // once the store address is known. A round's loads forward, or wait for store data that comes
    // late, or forward from a younger split store before an older one to the same bytes resolves.
    function void build_split_forward();
      logic [VA_WIDTH-1:0] base;
      logic [VA_WIDTH-1:0] boundary;
      logic [VA_WIDTH-1:0] other;
      logic [VA_WIDTH-1:0] store_va;
      mem_size_e size;
      prog_op_t op;
      int page;
      int kind;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);

      for (int round = 0; round < knobs.rounds; round++) begin
        page = urange(0, DATA_PAGES - 3);
        base = DATA_VA + VA_WIDTH'(page * 4096);
        kind = round % 3;
        case (round % 4)
          0, 3: boundary = base + VA_WIDTH'(64 * urange(0, 62) + 8 * urange(1, 7));
          1: boundary = base + VA_WIDTH'(64 * urange(1, 63));
          default: boundary = base + VA_WIDTH'(4096);
        endcase

        // The same page offset as the second part, one page further on
        other = boundary + VA_WIDTH'(4096);
        size = wide_size();
        store_va = boundary - VA_WIDTH'(urange(1, size_bytes(size) - 1));

        // Warm both words, then hold commit behind a slow load so the stores stay in the SQ
        ops.push_back(isolated_load(boundary - VA_WIDTH'(8), -1, 0));
        ops.push_back(isolated_load(boundary, -1, 0));
        ops.push_back(isolated_load(other, -1, 0));
        op = blank_op(KIND_LOAD);
        set_address(op, boundary - VA_WIDTH'(8));
        op.operand_delay = 30;
        op.barrier = 1'b1;
        ops.push_back(op);

        // An older store to the same bytes whose address comes last
        if (kind == 2) begin
          op = blank_op(KIND_STORE);
          op.size = size;
          set_address(op, store_va);
          op.data = {$urandom, $urandom};
          op.operand_delay = 25;
          op.data_delay = 0;
          ops.push_back(op);
        end

        op = blank_op(KIND_STORE);
        op.size = size;
        set_address(op, store_va);
        op.data = {$urandom, $urandom};
        op.operand_delay = 0;
        op.data_delay = kind == 1 ? 20 : 0;
        stored_words.push_back(boundary - VA_WIDTH'(8));
        stored_words.push_back(boundary);
        ops.push_back(op);

        // A split load of the store's bytes
        op = blank_op(KIND_LOAD);
        op.size = size;
        set_address(op, store_va);
        op.operand_delay = 6;
        op.check_kind = kind == 0 ? CHECK_FORWARD : kind == 1 ? CHECK_FORWARD_WAIT : CHECK_NO_FLUSH;
        ops.push_back(op);
        if (kind == 2) begin
          expect_covered_rounds++;
          continue;
        end

        // Doubleword loads of each part's word, which merge the store's bytes with the L1's
        for (int part = 0; part < 2; part++) begin
          op = blank_op(KIND_LOAD);
          set_address(op, boundary - VA_WIDTH'(8 - 8 * part));
          op.operand_delay = 8 + 2 * part;
          op.check_kind = kind == 0 ? CHECK_FORWARD : CHECK_FORWARD_WAIT;
          ops.push_back(op);
        end

        // A load at the second part's page offset in another page takes nothing from the store
        op = blank_op(KIND_LOAD);
        set_address(op, other);
        op.operand_delay = 12;
        ops.push_back(op);
      end
    endfunction

    // Uncached lines of a scenario, mapped when translating
    function logic [VA_WIDTH-1:0] uncached_line(logic [PA_WIDTH-1:0] page, int line);
      logic [VA_WIDTH-1:0] va;
      touched_lines.push_back(page + PA_WIDTH'(64 * line));
      if (!translating()) return VA_WIDTH'(page) + VA_WIDTH'(64 * line);
      va = UNCACHED_VA + VA_WIDTH'(page - IO_PAGE);
      tables.map(va, page, 0, FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00));
      return va + VA_WIDTH'(64 * line);
    endfunction

    // I/O and non-cacheable loads and stores among cacheable traffic and fences
    function void build_io_mix();
      logic [VA_WIDTH-1:0] io_lines[$];
      logic [VA_WIDTH-1:0] nc_lines[$];
      logic [VA_WIDTH-1:0] line;
      mem_size_e size;
      int roll;
      bit crossing;
      for (int i = 0; i < 4; i++) begin
        io_lines.push_back(uncached_line(IO_PAGE, i));
        nc_lines.push_back(uncached_line(NC_PAGE, i));
      end
      if (io_errors != 0) begin
        for (int i = 0; i < 2 * io_errors; i++) io_lines.push_back(uncached_line(IO_ERROR_PAGE, i));
        error_base_override  = IO_ERROR_PAGE;
        error_limit_override = IO_ERROR_PAGE + 56'h1000;
      end

      for (int i = 0; i < knobs.ops; i++) begin
        roll = urange(0, 99);
        if (roll < knobs.fence_pct) begin
          ops.push_back(random_fence());
          continue;
        end
        roll = urange(0, 99);
        size = mem_size_e'(urange(0, 3));
        if (roll < io_pct) line = io_lines[urange(0, io_lines.size()-1)];
        else if (roll < io_pct + nc_pct) line = nc_lines[urange(0, nc_lines.size()-1)];
        else line = good_lines[urange(0, good_lines.size()-1)];

        // A few accesses cross a word, which faults outside cacheable memory
        crossing = chance((roll < io_pct + nc_pct ? 3 : 5) * split_pct / 60);
        push_access(chance(knobs.store_pct), size, line + VA_WIDTH'(line_offset(
                    size_bytes(size), crossing)));
      end
    endfunction

    // Holes in the map and splits across region boundaries, among ordinary loads
    function void build_pma_map();
      logic [VA_WIDTH-1:0] faulting[$];
      logic [VA_WIDTH-1:0] good[$];
      logic [VA_WIDTH-1:0] va;
      int pick;
      if (translating()) begin
        tables.map(UNCACHED_VA + 64'h10_0000, HOLE_PAGE, 0, FLAGS_RW | (
                   effective_priv() == PRIV_U ? 8'h10 : 8'h00));
        faulting.push_back(UNCACHED_VA + 64'h10_0040);
        quiet_lines.push_back(HOLE_PAGE + 56'h40);
      end else begin
        faulting.push_back(64'h0000_0000_3000_0000);
        faulting.push_back(64'h0000_0000_3FFF_FFC0);
        faulting.push_back(64'h0001_0000_0000_0000);
        faulting.push_back(64'h00FF_FFFF_FFFF_FFC0);
        foreach (faulting[i]) quiet_lines.push_back(PA_WIDTH'(faulting[i]));
        good.push_back(64'h0000_0000_0FFF_FF80);
        good.push_back(64'h0000_FFFF_FFFF_FF80);
        good.push_back(64'h0000_0000_4000_0000);
        foreach (good[i]) touched_lines.push_back(PA_WIDTH'(good[i]));
        quiet_lines.push_back(56'h0000_0000_0FFF_FFC0);
        quiet_lines.push_back(56'h0000_0000_1FFF_FFC0);
        quiet_lines.push_back(56'h0000_0000_2FFF_FFC0);
        quiet_lines.push_back(56'h0000_FFFF_FFFF_FFC0);
      end

      for (int i = 0; i < knobs.ops; i++) begin
        // Splits across region boundaries only when the test asks for splits
        pick = urange(0, 4);
        if (pick == 1 && split_pct == 0) pick = 0;
        case (pick)
          0: begin
            va = faulting[urange(0, faulting.size()-1)] + VA_WIDTH'(line_offset(8, 1'b0));
            push_access(chance(40), SIZE_DOUBLE, va);
          end
          1: begin
            if (translating()) va = good_lines[urange(0, good_lines.size()-1)] + 64'h3C;
            else begin
              case (urange(0, 3))
                0: va = 64'h0000_0000_1000_0000;
                1: va = 64'h0000_0000_2000_0000;
                2: va = 64'h0000_0000_3000_0000;
                default: va = 64'h0001_0000_0000_0000;
              endcase
              va -= VA_WIDTH'(urange(1, 7));
            end
            push_access(chance(40), SIZE_DOUBLE, va);
          end
          2: begin
            if (good.size() == 0) ops.push_back(random_load());
            else
              push_access(chance(40), wide_size(), good[urange(0, good.size()-1)] + VA_WIDTH'(
                          line_offset(8, 1'b0)));
          end
          default: ops.push_back(chance(30) ? random_store() : random_load());
        endcase
      end
      drop_quiet_words();
    endfunction

    // PMP entries of every mode over a small window, locked and unlocked
    function void pmp_layout(ref csr_access_t list[$]);
      logic [PA_WIDTH-1:0] base;
      logic [XLEN-1:0] cfg0;
      logic [XLEN-1:0] cfg2;
      base = PMP_PAGES;
      add_csr(list, CSR_PMPADDR0 + 12'd0, 1'b1, XLEN'((base + 56'h010) >> 2));
      add_csr(list, CSR_PMPADDR0 + 12'd1, 1'b1, napot(base + 56'h040, 64));
      add_csr(list, CSR_PMPADDR0 + 12'd2, 1'b1, XLEN'((base + 56'h100) >> 2));
      add_csr(list, CSR_PMPADDR0 + 12'd3, 1'b1, XLEN'((base + 56'h180) >> 2));
      add_csr(list, CSR_PMPADDR0 + 12'd4, 1'b1, napot(base + 56'h200, 32));
      add_csr(list, CSR_PMPADDR0 + 12'd5, 1'b1, napot(base + 56'h200, 512));
      add_csr(list, CSR_PMPADDR0 + 12'd6, 1'b1, XLEN'((base + 56'h480) >> 2));
      add_csr(list, CSR_PMPADDR0 + 12'd7, 1'b1, napot(base + 56'h800, 256));
      add_csr(list, CSR_PMPADDR0 + 12'd8, 1'b1, XLEN'((base + 56'hA00) >> 2));
      add_csr(list, CSR_PMPADDR0 + 12'd9, 1'b1, napot(base + 56'hC00, 128));
      add_csr(list, CSR_PMPADDR0 + 12'd10, 1'b1, napot(base + 56'hC00, 512));
      add_csr(list, CSR_PMPADDR0 + 12'd11, 1'b1, XLEN'((base + 56'hE00) >> 2));
      add_csr(list, CSR_PMPADDR0 + 12'd12, 1'b1, XLEN'((base + 56'hF00) >> 2));
      add_csr(list, CSR_PMPADDR0 + 12'd14, 1'b1, napot(base + 56'h1000, 4096));
      add_csr(list, CSR_PMPADDR0 + 12'd15, 1'b1, 64'hFFFF_FFFF_FFFF_FFFF);

      // Entries 0 to 7: NA4 R, NAPOT RW, OFF, TOR R, NAPOT none, NAPOT RW, TOR RW, locked NAPOT R
      cfg0 = {8'h99, 8'h0B, 8'h1B, 8'h18, 8'h09, 8'h00, 8'h1B, 8'h11};

      // Entries 8 to 15: locked TOR RW, NAPOT none, locked NAPOT none, locked NA4 RW, TOR R,
      // OFF, NAPOT written W only, NAPOT RWX
      cfg2 = {8'h1F, 8'h1A, 8'h00, 8'h09, 8'h93, 8'h98, 8'h18, 8'h8B};
      add_csr(list, CSR_PMPCFG0, 1'b1, cfg0);
      add_csr(list, CSR_PMPCFG2, 1'b1, cfg2);
    endfunction

    // Addresses near the edges of the PMP window
    function logic [VA_WIDTH-1:0] pmp_address(int bytes);
      int edges[$] = '{'h010, 'h014, 'h040, 'h080, 'h100, 'h180, 'h200, 'h220, 'h2FC, 'h400,
                       'h480, 'h800, 'h87C, 'h900, 'hA00, 'hC00, 'hC80, 'hE00, 'hE04, 'hF00,
                       'h1000, 'h2000};
      int offset;
      if (chance(20)) offset = urange(0, 'h2000 - bytes);
      else offset = edges[urange(0, edges.size()-1)] + urange(-8, 7);
      if (offset < 0) offset = 0;
      return VA_WIDTH'(PMP_PAGES) + VA_WIDTH'(offset);
    endfunction

    // Keep an access when its outcome does not depend on how M mode treats unlocked
    // entries, or only such accesses when the scenario asks for them
    function bit pmp_wanted(flg_ref_model probe, prog_op_t op);
      access_result_t privileged;
      access_result_t skipping;
      probe.pmp_skip_unlocked = 1'b0;
      privileged = probe.check(op.va, op.size, op.kind == KIND_STORE);
      probe.pmp_skip_unlocked = 1'b1;
      skipping = probe.check(op.va, op.size, op.kind == KIND_STORE);
      probe.pmp_skip_unlocked = 1'b0;
      if (pmp_shadow != 0) return privileged.fault != skipping.fault || chance(10);
      return privileged.fault == skipping.fault;
    endfunction

    function flg_ref_model pmp_probe(csr_access_t list[$]);
      flg_ref_model probe;
      probe = new(tables, ctx);
      foreach (list[i]) if (list[i].write) probe.pmp.write(list[i].addr, list[i].data);
      return probe;
    endfunction

    function void add_pmp_accesses(flg_ref_model probe, int count);
      prog_op_t op;
      int tries;
      for (int i = 0; i < count; i++) begin
        tries = 0;
        do begin
          op = access_op(chance(40), mem_size_e'(urange(0, 3)), 64'd0);
          set_address(op, pmp_address(size_bytes(op.size)));
          tries++;
        end while (!pmp_wanted(probe, op) && tries < 50);
        if (tries >= 50) continue;
        ops.push_back(op);
        if (op.kind == KIND_STORE) begin
          stored_words.push_back({op.va[63:3], 3'd0});
          if (int'(op.va[2:0]) + size_bytes(op.size) > 8)
            stored_words.push_back({op.va[63:3], 3'd0} + 64'd8);
        end
      end
    endfunction

    function void add_pmp_lines();
      for (int line = 0; line < 'h2000 / 64 + 1; line++)
      touched_lines.push_back(PMP_PAGES + PA_WIDTH'(64 * line));
    endfunction

    function void build_pmp_modes();
      if (translating()) $fatal(1, "%s runs with translation off", knobs.test);
      add_pmp_lines();
      pmp_layout(csr_setup);
      add_pmp_accesses(pmp_probe(csr_setup), knobs.ops);
    endfunction

    // Rewrite PMP entries between groups of accesses, including writes that a lock ignores
    function void build_pmp_rewrite();
      csr_access_t state[$];
      int group;
      if (translating()) $fatal(1, "%s runs with translation off", knobs.test);
      add_pmp_lines();
      pmp_layout(csr_setup);
      state = csr_setup;
      for (int round = 0; round < knobs.rounds; round++) begin
        add_pmp_accesses(pmp_probe(state), 30);
        group = add_csr_op();
        case (round % 4)
          0: begin
            add_csr(csr_program, CSR_PMPCFG0, 1'b1, {8'h99, 8'h0B, 8'h19, 8'h18, 8'h0B, 8'h00,
                                                     8'h19, 8'h13}, group);
            add_csr(csr_program, CSR_PMPADDR0 + 12'd3, 1'b1, XLEN'((PMP_PAGES + 56'h1C0) >> 2),
                    group);
          end
          1: begin
            add_csr(csr_program, CSR_PMPADDR0 + 12'd7, 1'b1, XLEN'((PMP_PAGES + 56'h40) >> 2),
                    group);
            add_csr(csr_program, CSR_PMPADDR0 + 12'd10, 1'b1, 64'd0, group);
            add_csr(csr_program, CSR_PMPCFG2, 1'b1, 64'h1F1B_0000_0000_0000, group);
            add_csr(csr_program, CSR_PMPADDR0 + 12'd7, 1'b0, 64'd0, group);
          end
          2: begin
            add_csr(csr_program, CSR_PMPADDR0 + 12'd1, 1'b1, napot(PMP_PAGES + 56'h000, 256),
                    group);
            add_csr(csr_program, CSR_PMPADDR0 + 12'd4, 1'b1, napot(PMP_PAGES + 56'h200, 8),
                    group);
            add_csr(csr_program, CSR_PMPCFG0, 1'b0, 64'd0, group);
          end
          default: begin
            add_csr(csr_program, CSR_PMPCFG0, 1'b1, {8'h99, 8'h0B, 8'h1B, 8'h18, 8'h09, 8'h00,
                                                     8'h1B, 8'h11}, group);
            add_csr(csr_program, CSR_PMPADDR0 + 12'd1, 1'b1, napot(PMP_PAGES + 56'h040, 64),
                    group);
            add_csr(csr_program, CSR_PMPADDR0 + 12'd3, 1'b1, XLEN'((PMP_PAGES + 56'h180) >> 2),
                    group);
            add_csr(csr_program, CSR_PMPADDR0 + 12'd4, 1'b1, napot(PMP_PAGES + 56'h200, 32),
                    group);
          end
        endcase
        foreach (csr_program[i]) if (csr_program[i].group == group) state.push_back(csr_program[i]);
      end
      add_pmp_accesses(pmp_probe(state), 30);
    endfunction

    // WARL and lock rules of the PMP registers, read back through the CSR port
    function void build_pmp_warl();
      logic [XLEN-1:0] patterns[$] = '{64'hFFFF_FFFF_FFFF_FFFF, 64'h5A5A_5A5A_5A5A_5A5A,
                                       64'hA5A5_A5A5_A5A5_A5A5, 64'h0123_4567_89AB_CDEF};
      if (translating()) $fatal(1, "%s runs with translation off", knobs.test);
      add_pmp_lines();

      // Every pmpaddr and both pmpcfg registers take each pattern and read back
      foreach (patterns[p]) begin
        for (int i = 0; i < PMP_ENTRIES; i++) begin
          add_csr(csr_setup, CSR_PMPADDR0 + CSR_ADDR_WIDTH'(i), 1'b1, patterns[p] ^ XLEN'(i));
          add_csr(csr_setup, CSR_PMPADDR0 + CSR_ADDR_WIDTH'(i), 1'b0, 64'd0);
        end
        add_csr(csr_setup, CSR_PMPCFG0, 1'b1, patterns[p] & 64'h7F7F_7F7F_7F7F_7F7F);
        add_csr(csr_setup, CSR_PMPCFG0, 1'b0, 64'd0);
        add_csr(csr_setup, CSR_PMPCFG2, 1'b1, patterns[p] & 64'h7F7F_7F7F_7F7F_7F7F);
        add_csr(csr_setup, CSR_PMPCFG2, 1'b0, 64'd0);
      end

      // R=0 with W=1 in every entry, and the registers RV64 lacks
      add_csr(csr_setup, CSR_PMPCFG0, 1'b1, 64'h0E0E_0A0A_1A1A_0202);
      add_csr(csr_setup, CSR_PMPCFG0, 1'b0, 64'd0);
      add_csr(csr_setup, CSR_PMPCFG2, 1'b1, 64'h0606_1E1E_0202_0A0A);
      add_csr(csr_setup, CSR_PMPCFG2, 1'b0, 64'd0);
      add_csr(csr_setup, CSR_PMPCFG0 + 12'd1, 1'b0, 64'd0);
      add_csr(csr_setup, CSR_PMPCFG0 + 12'd3, 1'b0, 64'd0);

      // Lock entries 3 (TOR) and 9 (NAPOT), then try to change them and entry 2
      add_csr(csr_setup, CSR_PMPCFG0, 1'b1, 64'h0000_0000_8B00_0000);
      add_csr(csr_setup, CSR_PMPCFG2, 1'b1, 64'h0000_0000_0000_9900);
      for (int i = 0; i < PMP_ENTRIES; i++) begin
        add_csr(csr_setup, CSR_PMPADDR0 + CSR_ADDR_WIDTH'(i), 1'b1, 64'h1234_5678 + XLEN'(i));
        add_csr(csr_setup, CSR_PMPADDR0 + CSR_ADDR_WIDTH'(i), 1'b0, 64'd0);
      end
      add_csr(csr_setup, CSR_PMPCFG0, 1'b1, 64'h1F1F_1F1F_001F_1F1F);
      add_csr(csr_setup, CSR_PMPCFG0, 1'b0, 64'd0);
      add_csr(csr_setup, CSR_PMPCFG2, 1'b1, 64'h1F1F_1F1F_1F1F_001F);
      add_csr(csr_setup, CSR_PMPCFG2, 1'b0, 64'd0);

      // Give the window a final layout in the free entries and run accesses against it
      add_csr(csr_setup, CSR_PMPADDR0 + 12'd0, 1'b1, napot(PMP_PAGES, 1024));
      add_csr(csr_setup, CSR_PMPADDR0 + 12'd15, 1'b1, 64'hFFFF_FFFF_FFFF_FFFF);
      add_csr(csr_setup, CSR_PMPCFG0, 1'b1, 64'h0000_0000_0000_0019);
      add_csr(csr_setup, CSR_PMPCFG2, 1'b1, 64'h1F00_0000_0000_0000);
      add_pmp_accesses(pmp_probe(csr_setup), knobs.ops);
    endfunction

    // Atomics outside cacheable memory or misaligned, which fault and touch nothing, among
    // plain loads and stores; an LR to cacheable memory is the control
    function void build_atomic_pma();
      logic [VA_WIDTH-1:0] targets[$];
      logic [VA_WIDTH-1:0] va;
      prog_op_t op;
      int pick;
      targets.push_back(uncached_line(IO_PAGE, 0));
      targets.push_back(uncached_line(NC_PAGE, 0));
      if (!translating()) begin
        targets.push_back(VA_WIDTH'(HOLE_PAGE));
        quiet_lines.push_back(HOLE_PAGE);
      end
      for (int i = 0; i < knobs.ops; i++) begin
        if (!chance(30)) begin
          ops.push_back(chance(knobs.store_pct) ? random_store() : random_load());
          continue;
        end
        pick = urange(0, 2);
        op = blank_op(pick == 0 ? KIND_LR : (pick == 1 ? KIND_SC : KIND_AMO));
        op.size = chance(50) ? SIZE_WORD : SIZE_DOUBLE;
        op.amo_op = AMO_OP_WIDTH'(urange(0, 8));
        op.aq = chance(30);
        op.rl = chance(30);
        op.data = {$urandom, $urandom};
        if (chance(25)) begin
          // Misaligned in cacheable memory
          va = good_lines[urange(0, good_lines.size()-1)] + VA_WIDTH'(8 * urange(0, 7));
          va += VA_WIDTH'(op.size == SIZE_WORD ? urange(1, 3) : urange(1, 7));
        end else if (op.kind == KIND_LR && chance(30)) begin
          va = good_lines[urange(0, good_lines.size()-1)] + VA_WIDTH'(8 * urange(0, 7));
        end else begin
          va = targets[urange(0, targets.size()-1)] + VA_WIDTH'(8 * urange(0, 7));
        end
        op.va = va;
        op.base = va;
        op.offset = '0;
        ops.push_back(op);
      end
    endfunction

    // A store whose address and data come late and a load of its bytes, in a loop with
    // independent loads, so that the load runs ahead of the store unless the predictor holds it
    function void build_mdp();
      logic [VA_WIDTH-1:0] target;
      prog_op_t op;
      int group;
      int rounds;
      target = good_lines[0] + 64'h30;
      warm_lines(good_lines.size() < 4 ? good_lines.size() : 4);
      if (knobs.test == "mdp_clear") begin
        add_csr(csr_setup, CSR_LSU_CTRL, 1'b1, lsuctrl_value(0, mdp_off == 0));
        rounds = 3 * mdp_rounds + 150;
      end else rounds = knobs.rounds;
      for (int round = 0; round < rounds; round++) begin
        // Phases of the clear test: trained, cleared by a write, cleared every 1,024 cycles
        if (knobs.test == "mdp_clear" && (round == mdp_rounds || round == 2 * mdp_rounds)) begin
          group = add_csr_op();
          add_csr(csr_program, CSR_LSU_CTRL, 1'b1, lsuctrl_value(round == mdp_rounds ? 0 : 1,
                                                                 1'b1), group);
        end
        op = blank_op(KIND_STORE);
        set_address(op, target);
        op.data = {$urandom, $urandom};
        op.operand_delay = 18;
        op.data_delay = 20;
        op.pc = CODE_BASE + 64'h100;
        op.timed = 1'b1;

        // Run the clear test one round at a time, so that its phases span many cycles
        op.barrier = round == 0 || knobs.test == "mdp_clear";
        ops.push_back(op);
        op = blank_op(KIND_LOAD);
        set_address(op, target);
        op.operand_delay = 0;
        op.pc = CODE_BASE + 64'h104;
        op.timed = 1'b1;
        ops.push_back(op);
        for (int i = 0; i < 2; i++) begin
          op = blank_op(KIND_LOAD);
          set_address(op, good_lines[1+i%(good_lines.size()-1)] + VA_WIDTH'(8 * urange(0, 7)));
          op.operand_delay = 0;
          op.pc = CODE_BASE + 64'h108 + VA_WIDTH'(4 * i);
          op.timed = 1'b1;
          ops.push_back(op);
        end
      end
      stored_words.push_back(target);
    endfunction

    // The operation placed first after the given reset: a load, a store, an LR or AMO, or an
    // uncached load or store, each on a line that the read-back or the device checks
    function prog_op_t reset_probe(int count);
      prog_op_t op;
      case (reset_first)
        "load": op = access_op(1'b0, mem_size_e'(urange(0, 3)), 64'd0);
        "store": op = access_op(1'b1, SIZE_DOUBLE, 64'd0);
        "atomic": begin
          op = blank_op(count % 2 == 0 ? KIND_AMO : KIND_LR);
          op.size = chance(50) ? SIZE_WORD : SIZE_DOUBLE;
          op.amo_op = AMO_OP_WIDTH'(urange(0, 8));
          op.data = {$urandom, $urandom};
        end
        "uncached": op = access_op(count % 2 == 1, SIZE_WORD, 64'd0);
        default: $fatal(1, "reset_first=%s is not a probe kind", reset_first);
      endcase
      case (reset_first)
        "load": set_address(op, pick_address(op.size, 1'b0));
        "uncached": set_address(op, probe_io_line + VA_WIDTH'(4 * urange(0, 15)));
        "store": set_address(op, stored_words[urange(0, stored_words.size()-1)]);
        default: begin
          op.va = stored_words[urange(0, stored_words.size()-1)];
          op.base = op.va;
          op.offset = '0;
        end
      endcase
      op.operand_delay = 0;
      op.data_delay = 0;
      op.urgent = 1'b1;
      return op;
    endfunction

    // One store of a directed predictor round, its address and data late by the given delays
    function prog_op_t mdp_store(logic [VA_WIDTH-1:0] va, logic [VA_WIDTH-1:0] pc,
                                 int address_delay, int data_delay);
      prog_op_t op;
      op = blank_op(KIND_STORE);
      set_address(op, va);
      op.data = {$urandom, $urandom};
      op.operand_delay = address_delay;
      op.data_delay = data_delay;
      op.pc = pc;
      return op;
    endfunction

    // Rounds of slow stores and a load of their bytes with fixed PCs, one round at a time.
    // Case train: store A, load L. Case merge: rounds of A then L, B then L, and A, B, L with
    // B's address early and its data late, so that A and B join the set of L. Independent
    // loads with their own PCs follow every round and must never wait.
    function void build_mdp_directed();
      logic [VA_WIDTH-1:0] page;
      logic [VA_WIDTH-1:0] target;
      prog_op_t op;
      int group;
      int kind;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      page = DATA_VA + 64'h2000;
      target = page + 64'h0C8;
      for (int line = 0; line < 4; line++) begin
        op = blank_op(KIND_LOAD);
        op.operand_delay = 0;
        set_address(op, page + VA_WIDTH'(64 * line));
        ops.push_back(op);
      end
      add_csr(csr_setup, CSR_LSU_CTRL, 1'b1, lsuctrl_value(mdp_interval, mdp_off == 0));
      if (mdp_case == "pairs") begin
        build_mdp_pairs(target, page + 64'h0E0);
        return;
      end
      if (mdp_case == "clear_wait") begin
        build_mdp_clear_wait(target, page + 64'h0E0, page + 64'h080);
        return;
      end

      for (int round = 0; round < knobs.rounds; round++) begin
        // Clear the predictor with a write to lsuctrl in the middle of the run
        if (round == mdp_write_round) begin
          group = add_csr_op();
          add_csr(csr_program, CSR_LSU_CTRL, 1'b1, lsuctrl_value(mdp_interval, mdp_off == 0),
                  group);
        end

        // Pick the stores of this round
        kind = mdp_case == "merge" ? round % 3 : 0;
        case (kind)
          0: ops.push_back(mdp_store(target, CODE_BASE + 64'h300, 18, 20));
          1: ops.push_back(mdp_store(target, CODE_BASE + 64'h340, 18, 20));
          default: begin
            ops.push_back(mdp_store(target, CODE_BASE + 64'h300, 24, 20));
            ops.push_back(mdp_store(target, CODE_BASE + 64'h340, 0, 10));
          end
        endcase
        ops[ops.size()-(kind==2 ? 2 : 1)].barrier = 1'b1;

        op = blank_op(KIND_LOAD);
        set_address(op, target);
        op.operand_delay = 0;
        op.pc = CODE_BASE + 64'h380;
        op.check_kind = CHECK_MDP_PAIR;
        ops.push_back(op);
        for (int i = 0; i < 2; i++) begin
          op = blank_op(KIND_LOAD);
          set_address(op, page + VA_WIDTH'(64 * (1 + i) + 8 * urange(0, 7)));
          op.operand_delay = 0;
          op.pc = CODE_BASE + 64'h3C0 + VA_WIDTH'(4 * i);
          ops.push_back(op);
        end
      end
      stored_words.push_back(target);
    endfunction

    // One directed load of a predictor round
    function prog_op_t mdp_load(logic [VA_WIDTH-1:0] va, logic [VA_WIDTH-1:0] pc, bit pair);
      prog_op_t op;
      op = blank_op(KIND_LOAD);
      set_address(op, va);
      op.operand_delay = 0;
      op.pc = pc;
      if (pair) op.check_kind = CHECK_MDP_PAIR;
      return op;
    endfunction

    // Two pairs trained into two sets, store A with load A and store B with load B. Each later
    // round dispatches store B with its address and data at once and lets it commit, then store
    // A with late address and data, load A and load B. Load A must wait for store A, and load B
    // must not wait, because the last store of its set has its address and data.
    function void build_mdp_pairs(logic [VA_WIDTH-1:0] target_a, logic [VA_WIDTH-1:0] target_b);
      for (int round = 0; round < knobs.rounds; round++) begin
        if (round < 2 * MdpTrainRounds) begin
          ops.push_back(mdp_store(round < MdpTrainRounds ? target_a : target_b,
                                  round < MdpTrainRounds ? MdpStoreA : MdpStoreB, 18, 20));
          ops[ops.size()-1].barrier = 1'b1;
          ops.push_back(mdp_load(round < MdpTrainRounds ? target_a : target_b,
                                 round < MdpTrainRounds ? MdpLoadA : MdpLoadB, 1'b1));
          continue;
        end
        ops.push_back(mdp_store(target_b, MdpStoreB, 0, 0));
        ops[ops.size()-1].barrier = 1'b1;
        ops.push_back(mdp_store(target_a, MdpStoreA, 18, 20));
        ops[ops.size()-1].barrier = 1'b1;
        ops.push_back(mdp_load(target_a, MdpLoadA, 1'b1));
        ops.push_back(mdp_load(target_b, MdpLoadB, 1'b1));
      end
      stored_words.push_back(target_a);
      stored_words.push_back(target_b);
    endfunction

    // Pair A is trained into the first set, then a store of it waits for its address across the
    // next periodic clear. Behind it runs a chain of rounds that keeps the block dispatching:
    // every round has a store with one fixed PC and a load with a PC of its own, which runs ahead
    // and is flushed when the store's address arrives, so the younger rounds dispatch again. The
    // chain loads join the chain store's set, so the chain allocates one set per clear, and after
    // the clear that is the first set again. Loads of a word that no store writes follow each
    // chain load, so that with one dispatch a cycle the rest of the round dispatches after the
    // training writes of a flush, and a load with pair A's PC ends the round. One of these,
    // dispatched after the clear, runs ahead of the old store and joins that store's set from
    // before the clear when it resolves, so later loads with pair A's PC wait for the chain store.
    function void build_mdp_clear_wait(logic [VA_WIDTH-1:0] target_a, logic [VA_WIDTH-1:0] target_b,
                                       logic [VA_WIDTH-1:0] quiet);
      logic [VA_WIDTH-1:0] pc;
      if (mdp_interval != 1) $fatal(1, "mdp_case=clear_wait needs mdp_interval=1");
      for (int round = 0; round < MdpTrainRounds; round++) begin
        ops.push_back(mdp_store(target_a, MdpStoreA, 18, 20));
        ops[ops.size()-1].barrier = 1'b1;
        ops.push_back(mdp_load(target_a, MdpLoadA, 1'b1));
      end
      ops.push_back(mdp_store(target_a, MdpStoreA, MdpClearWaitDelay, 0));
      ops[ops.size()-1].barrier = 1'b1;
      for (int round = 0; round < knobs.rounds; round++) begin
        pc = CODE_BASE + 64'h1000 + VA_WIDTH'(16 * round);
        ops.push_back(mdp_store(target_b, MdpStoreB, MdpChainDelay, 0));
        ops.push_back(mdp_load(target_b, pc, 1'b1));
        for (int i = 0; i < MdpClearWaitFill; i++)
        ops.push_back(mdp_load(quiet + VA_WIDTH'(8 * (i % 8)), CODE_BASE + 64'h2000 + VA_WIDTH'(4 * i),
                               1'b0));
        ops.push_back(mdp_load(target_a, MdpLoadA, 1'b1));
      end
      stored_words.push_back(target_a);
      stored_words.push_back(target_b);
    endfunction

    // Two loads of one resident word, the younger issued first, held from commit by an older
    // miss to a line that no other round uses. The testbench asks the other agent to invalidate
    // the word's line at a swept time around the writebacks of the two loads.
    function void build_inval_window();
      logic [VA_WIDTH-1:0] target;
      logic [VA_WIDTH-1:0] hold;
      prog_op_t op;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      if (knobs.rounds > DATA_PAGES * 48) $fatal(1, "%s has at most %0d rounds", knobs.test, DATA_PAGES * 48);
      for (int round = 0; round < knobs.rounds; round++) begin
        target = DATA_VA + VA_WIDTH'((round % DATA_PAGES) * 4096 + 64 * (round % 16) + 8 * urange(0, 7));
        hold = DATA_VA + VA_WIDTH'((round % DATA_PAGES) * 4096 + 64 * (16 + round / DATA_PAGES));
        ops.push_back(isolated_load(target, -1, 0));
        ops.push_back(isolated_load(hold, -1, 0));

        op = blank_op(KIND_LOAD);
        set_address(op, target);
        op.operand_delay = 10;
        op.check_kind = CHECK_INVAL_OLDER;
        ops.push_back(op);
        op = blank_op(KIND_LOAD);
        set_address(op, target);
        op.operand_delay = 0;
        op.check_kind = CHECK_INVAL_YOUNGER;
        ops.push_back(op);
      end
    endfunction

    // Split loads across two lines of a page mapped at two virtual pages that differ in VA
    // bit 12. Each round uses two fresh lines k and k+1 and one of three cases: line k loaded
    // through the other name, so that the first part finds it in the alias set; line k+1
    // loaded through the other name, for the second part; line k never loaded, so that the
    // first part waits for its fill while the second part hits.
    function void build_split_alias_directed();
      logic [VA_WIDTH-1:0] name[2];
      logic [VA_WIDTH-1:0] first;
      logic [PA_WIDTH-1:0] frame;
      prog_op_t op;
      int line;
      int pick;
      int slot;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      for (int round = 0; round < knobs.rounds; round++) begin
        slot = round % 8;
        line = (3 * (round / 8) * 8 + 5 * slot) % 62;
        frame = data_page[8 + slot];
        name[0] = DATA_VA + 64'h40_0000 + VA_WIDTH'(slot * 8192);
        name[1] = name[0] + 64'h1000;
        if (round < 8) begin
          tables.map(name[0], frame, 0, FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00));
          tables.map(name[1], frame, 0, FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00));
        end
        once_lines.push_back(frame + PA_WIDTH'(64 * line));
        once_lines.push_back(frame + PA_WIDTH'(64 * (line + 1)));

        // Bring in the lines of the case, through the name the split load does not use
        pick = urange(0, 1);
        case (round % 3)
          0: begin
            ops.push_back(isolated_load(name[1-pick] + VA_WIDTH'(64 * line + 8), -1, 0));
            ops.push_back(isolated_load(name[pick] + VA_WIDTH'(64 * (line + 1) + 8), -1, 0));
          end
          1: begin
            ops.push_back(isolated_load(name[pick] + VA_WIDTH'(64 * line + 8), -1, 0));
            ops.push_back(isolated_load(name[1-pick] + VA_WIDTH'(64 * (line + 1) + 8), -1, 0));
          end
          default: ops.push_back(isolated_load(name[pick] + VA_WIDTH'(64 * (line + 1) + 8), -1, 0));
        endcase

        // The split load, alone
        op = blank_op(KIND_LOAD);
        op.size = wide_size();
        first = name[pick] + VA_WIDTH'(64 * line + 64 - urange(1, size_bytes(op.size) - 1));
        set_address(op, first);
        op.is_unsigned = op.size != SIZE_DOUBLE && chance(50);
        op.operand_delay = 0;
        op.barrier = 1'b1;
        ops.push_back(op);
      end
    endfunction

    function logic [XLEN-1:0] lsuctrl_value(int clear_interval, bit mdp_enable);
      logic [XLEN-1:0] value;
      value = XLEN'(CTRL_LOCKOUT_RESET) << CTRL_LOCKOUT_LSB;
      value |= XLEN'(clear_interval) << CTRL_MDP_CLEAR_LSB;
      value |= XLEN'(knobs.waypred_off == 0) << CTRL_WAYPRED_ENABLE_BIT;
      value |= XLEN'(mdp_enable) << CTRL_MDP_ENABLE_BIT;
      return value;
    endfunction

    function bit has_line(logic [VA_WIDTH-1:0] lines[$], logic [VA_WIDTH-1:0] line);
      foreach (lines[i]) if (lines[i] == line) return 1'b1;
      return 1'b0;
    endfunction

    // Loads and stores over lines that crowd a few sets, with another agent taking lines
    // that the hart holds and lines that it dropped. With sb_store_lines set, stores go to that
    // many lines only, so the store buffer never holds any other line.
    function void build_filter_snoops();
      logic [VA_WIDTH-1:0] va;
      logic [VA_WIDTH-1:0] store_va[$];
      logic [VA_WIDTH-1:0] held_va[$];
      logic [PA_WIDTH-1:0] pa;
      prog_op_t op;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      if (sb_store_lines == 0) build_random(knobs.ops);
      else begin
        // Take the first distinct data-page lines for the stores
        foreach (good_lines[i]) begin
          if (store_va.size() == sb_store_lines) break;
          if (good_lines[i] < DATA_VA || good_lines[i] >= DATA_VA + VA_WIDTH'(DATA_PAGES * 4096))
            continue;
          if (!has_line(store_va, good_lines[i])) store_va.push_back(good_lines[i]);
        end
        if (store_va.size() < sb_store_lines) $fatal(1, "too few lines for %0d store lines", sb_store_lines);
        for (int i = 0; i < knobs.ops; i++) begin
          if (!chance(knobs.store_pct)) begin
            ops.push_back(random_load());
            continue;
          end
          op = blank_op(KIND_STORE);
          op.size = mem_size_e'($urandom_range(3));
          op.data = {$urandom, $urandom};
          set_address(op, store_va[urange(0, store_va.size()-1)] + VA_WIDTH'(8 * urange(0, 7)) +
                      VA_WIDTH'(urange(0, 8 / size_bytes(op.size) - 1) * size_bytes(op.size)));
          stored_words.push_back({op.va[63:3], 3'd0});
          ops.push_back(op);
        end
      end
      agent_base  = DATA_BASE;
      agent_lines = DATA_PAGES * 64;
      filter_agent = 1;
      foreach (good_lines[i]) begin
        va = good_lines[i];
        if (va < DATA_VA || va >= DATA_VA + VA_WIDTH'(DATA_PAGES * 4096)) continue;
        pa = data_page[int'((va-DATA_VA)>>12)] + PA_WIDTH'(va[11:6] * 64);
        if (!has_line(store_va, va)) filter_lines.push_back(pa);
        else if (!has_line(held_va, va)) begin
          held_va.push_back(va);
          held_lines.push_back(pa);
        end
      end
    endfunction
