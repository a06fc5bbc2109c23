// Error answers, exposed loads, fence epochs and SFENCE.VMA under flushes

    localparam logic [PA_WIDTH-1:0] NC_ERROR_PAGE = NC_PAGE + 56'h4000;
    localparam logic [VA_WIDTH-1:0] ERROR_LINE_VA = 64'h0000_0017_0000_0000;
    localparam int StreamLoads = 56;

    string error_kind;
    string expose_kind;
    int min_reached;
    int grant_hold;
    logic [PA_WIDTH-1:0] epoch_older_lines[$];
    logic [PA_WIDTH-1:0] epoch_error_lines[$];
    logic [PA_WIDTH-1:0] epoch_younger_lines[$];

    function void read_corner_knobs();
      error_kind = "uncached";
      expose_kind = "fence";
      grant_hold = 150;
      void'($value$plusargs("error_kind=%s", error_kind));
      void'($value$plusargs("expose_kind=%s", expose_kind));
      void'($value$plusargs("min_reached=%d", min_reached));
      void'($value$plusargs("grant_hold=%d", grant_hold));
    endfunction

    function logic [PTE_FLAGS_WIDTH-1:0] data_flags();
      return FLAGS_RW | (effective_priv() == PRIV_U ? 8'h10 : 8'h00);
    endfunction

    // Rounds of one load whose answer carries an error, behind it a stream of hits on both
    // pipes. With WAYPRED_EN clear every hit takes the mispredict path, so the pass that the
    // error wakes meets a load one cycle ahead of it on its pipe that cancels it.
    function void build_error_cancel();
      logic [VA_WIDTH-1:0] hot[$];
      logic [VA_WIDTH-1:0] target;
      prog_op_t op;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      if (knobs.waypred_off == 0) $fatal(1, "%s needs waypred_off=1", knobs.test);
      if (knobs.rounds > 64) $fatal(1, "%s has at most 64 rounds", knobs.test);

      // Map the failing lines
      case (error_kind)
        "uncached": begin
          error_base_override  = NC_ERROR_PAGE;
          error_limit_override = NC_ERROR_PAGE + 56'h1000;
        end
        "fill": tables.map(ERROR_LINE_VA, ERROR_BASE, 0, data_flags());
        default: $fatal(1, "unknown error_kind %s", error_kind);
      endcase

      // Warm the lines of the stream
      for (int i = 0; i < 4; i++) hot.push_back(race_line(1, 2 * i));
      foreach (hot[i]) ops.push_back(isolated_load(hot[i], -1, 0));

      for (int round = 0; round < knobs.rounds; round++) begin
        if (error_kind == "uncached") target = uncached_line(NC_ERROR_PAGE, round);
        else target = ERROR_LINE_VA + VA_WIDTH'(64 * round);
        op = isolated_load(target + VA_WIDTH'(8 * urange(0, 7)), -1, 0);
        op.check_kind = CHECK_ERROR_LOAD;
        ops.push_back(op);

        // Start the stream a few cycles apart from round to round, one pair of hits a cycle
        for (int i = 0; i < StreamLoads; i++) begin
          op = blank_op(KIND_LOAD);
          set_address(op, hot[urange(0, hot.size() - 1)] + VA_WIDTH'(8 * urange(0, 7)));
          op.pipe = i % 2;
          op.issue_gap = i == 0 ? 4 + round % 8 : (i % 2 == 0 ? 1 : 0);
          op.check_kind = CHECK_ERROR_STREAM;
          ops.push_back(op);
        end
      end
    endfunction

    // Message passing: a late load of y, then fence r,r (or lr.aq y alone, or amoadd.d.aq w), ld x,
    // ld z. The testbench invalidates x after ld x has written back and flushes from ld z around
    // the completion of the fence or atomic.
    function void build_fence_expose();
      logic [VA_WIDTH-1:0] x_line;
      logic [VA_WIDTH-1:0] y_line;
      logic [VA_WIDTH-1:0] z_line;
      logic [VA_WIDTH-1:0] w_line;
      prog_op_t op;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      if (!(expose_kind inside {"fence", "lr", "amo"})) $fatal(1, "unknown expose_kind %s", expose_kind);
      if (knobs.rounds > DATA_PAGES) $fatal(1, "%s has at most %0d rounds", knobs.test, DATA_PAGES);
      if (rob_skip == 0) rob_skip = 48;

      // Give each line a set of its own but for one other round, so the LR's line, which it
      // holds in M, is never evicted
      for (int round = 0; round < knobs.rounds; round++) begin
        x_line = race_line(round, 4 * (round % 16));
        y_line = x_line + 64'h40;
        z_line = x_line + 64'h80;
        w_line = x_line + 64'hC0;
        ops.push_back(isolated_load(x_line, -1, 0));
        ops.push_back(isolated_load(z_line, -1, 0));

        // Order ld x and ld z behind the late y
        if (expose_kind == "fence") begin
          op = isolated_load(y_line + VA_WIDTH'(8 * urange(0, 7)), -1, 0);
          op.check_kind = CHECK_EXPOSE_LATE;
          ops.push_back(op);
          op = blank_op(KIND_FENCE);
          op.pred = 4'b0010;
          op.succ = 4'b0010;
          op.operand_delay = 0;
          op.check_kind = CHECK_EXPOSE_ORDER;
          ops.push_back(op);
        end else if (expose_kind == "amo") begin
          op = isolated_load(y_line + VA_WIDTH'(8 * urange(0, 7)), -1, 0);
          op.check_kind = CHECK_EXPOSE_LATE;
          ops.push_back(op);

          // Add to a line of its own, which the AMO takes with a GetM once ld y has committed
          op = blank_op(KIND_AMO);
          op.amo_op = AMO_ADD;
          op.aq = 1'b1;
          op.data = {$urandom, $urandom};
          op.va = w_line + VA_WIDTH'(8 * urange(0, 7));
          op.base = op.va;
          op.offset = '0;
          op.operand_delay = 0;
          op.data_delay = 0;
          op.check_kind = CHECK_EXPOSE_ORDER;
          stored_words.push_back(op.va);
          ops.push_back(op);
        end else begin
          op = blank_op(KIND_LR);
          set_address(op, y_line + VA_WIDTH'(8 * urange(0, 7)));
          op.aq = 1'b1;
          op.operand_delay = 0;
          op.barrier = 1'b1;
          op.check_kind = CHECK_EXPOSE_ORDER;
          ops.push_back(op);
        end

        op = race_load(x_line + VA_WIDTH'(8 * urange(0, 7)), 0, CHECK_EXPOSE_NAMED);
        ops.push_back(op);
        op = race_load(z_line + VA_WIDTH'(8 * urange(0, 7)), 0, CHECK_EXPOSE_YOUNGER);
        ops.push_back(op);
      end
    endfunction

    // Store A (its grant held back by the L2), fence w,w, then a store to a failing line and
    // stores to three lines that the hart holds in M, in rounds that each start from an empty
    // store buffer
    function void build_epoch_error();
      logic [VA_WIDTH-1:0] older;
      logic [VA_WIDTH-1:0] younger[3];
      prog_op_t op;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      if (knobs.rounds > DATA_PAGES) $fatal(1, "%s has at most %0d rounds", knobs.test, DATA_PAGES);
      tables.map(ERROR_LINE_VA, ERROR_BASE, 0, data_flags());
      for (int round = 0; round < knobs.rounds; round++) begin
        older = race_line(round, 20);
        for (int i = 0; i < 3; i++) younger[i] = race_line(round, 24 + 2 * i);
        epoch_older_lines.push_back(data_page[round] + PA_WIDTH'(64 * 20));
        epoch_error_lines.push_back(ERROR_BASE + PA_WIDTH'(64 * round));

        // Take the younger lines in M, then drain
        for (int i = 0; i < 3; i++) begin
          op = blank_op(KIND_STORE);
          op.data = {$urandom, $urandom};
          set_address(op, younger[i] + VA_WIDTH'(8 * urange(0, 7)));
          op.operand_delay = 0;
          op.data_delay = 0;
          op.barrier = i == 0;
          stored_words.push_back(op.va);
          store_lines.push_back(data_page[round] + PA_WIDTH'(64 * (24 + 2 * i)));
          epoch_younger_lines.push_back(data_page[round] + PA_WIDTH'(64 * (24 + 2 * i)));
          ops.push_back(op);
        end
        op = blank_op(KIND_FENCE);
        op.pred = 4'b0011;
        op.succ = 4'b0011;
        op.operand_delay = 0;
        ops.push_back(op);

        // Older epoch
        op = blank_op(KIND_STORE);
        op.data = {$urandom, $urandom};
        set_address(op, older + VA_WIDTH'(8 * urange(0, 7)));
        op.operand_delay = 0;
        op.data_delay = 0;
        op.barrier = 1'b1;
        op.check_kind = CHECK_EPOCH_OLDER;
        stored_words.push_back(op.va);
        store_lines.push_back(data_page[round] + PA_WIDTH'(64 * 20));
        ops.push_back(op);
        op = blank_op(KIND_FENCE);
        op.pred = 4'b0001;
        op.succ = 4'b0001;
        op.operand_delay = 0;
        ops.push_back(op);

        // Younger epoch, led by the store whose GetM fails
        op = blank_op(KIND_STORE);
        op.data = {$urandom, $urandom};
        set_address(op, ERROR_LINE_VA + VA_WIDTH'(64 * round + 8 * urange(0, 7)));
        op.operand_delay = 0;
        op.data_delay = 0;
        op.check_kind = CHECK_EPOCH_ERROR;
        ops.push_back(op);
        for (int i = 0; i < 3; i++) begin
          op = blank_op(KIND_STORE);
          op.data = {$urandom, $urandom};
          set_address(op, younger[i] + VA_WIDTH'(8 * urange(0, 7)));
          op.operand_delay = 0;
          op.data_delay = 0;
          op.check_kind = CHECK_EPOCH_YOUNGER;
          stored_words.push_back(op.va);
          ops.push_back(op);
        end

        // Drain before the next round
        op = blank_op(KIND_FENCE);
        op.pred = 4'b0011;
        op.succ = 4'b0011;
        op.operand_delay = 0;
        ops.push_back(op);
      end
    endfunction

    // Rounds of an SFENCE.VMA alone at the head, with younger loads behind it that the core
    // flushes while the request waits for sfence_req_ready and again after it is taken
    function void build_sfence_hold();
      logic [VA_WIDTH-1:0] page_va;
      prog_op_t op;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      for (int round = 0; round < knobs.rounds; round++) begin
        page_va = race_line(round % DATA_PAGES, 0);
        ops.push_back(isolated_load(page_va + 64'h40, -1, 0));
        op = sfence_op(round % 2 == 0, page_va, round % 4 >= 2);
        op.barrier = 1'b1;
        op.operand_delay = 0;
        op.check_kind = CHECK_SFENCE_HELD;
        ops.push_back(op);
        for (int i = 0; i < 4; i++) begin
          op = blank_op(KIND_LOAD);
          op.operand_delay = urange(0, 2);
          set_address(op, page_va + VA_WIDTH'(64 * (i + 1) + 8 * urange(0, 7)));
          ops.push_back(op);
        end
      end
    endfunction
