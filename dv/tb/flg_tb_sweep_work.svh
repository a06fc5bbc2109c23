// Queue index sweep scenarios

    int first_pct;
    int edge_flush;
    int sweep_snoop;
    int wake_strict;
    int edge_kind;
    int late_rounds;
    int fresh_pages;
    int close_wraps;
    int sweep_fresh_pages[$];
    int sweep_warm_pages[$];
    logic [VA_WIDTH-1:0] sweep_warm_lines[$];
    logic [PA_WIDTH-1:0] sweep_snoop_lines[$];

    function void read_sweep_knobs();
      first_pct = 50;
      fresh_pages = 3;
      void'($value$plusargs("first_pct=%d", first_pct));
      void'($value$plusargs("edge_flush=%d", edge_flush));
      void'($value$plusargs("sweep_snoop=%d", sweep_snoop));
      void'($value$plusargs("wake_strict=%d", wake_strict));
      void'($value$plusargs("edge_kind=%d", edge_kind));
      void'($value$plusargs("late_rounds=%d", late_rounds));
      void'($value$plusargs("fresh_pages=%d", fresh_pages));
      void'($value$plusargs("close_wraps=%d", close_wraps));
    endfunction

    // Line n of data page p, by the address the hart uses
    function logic [VA_WIDTH-1:0] sweep_line(int page, int line);
      if (translating()) return DATA_VA + VA_WIDTH'(page * 4096 + line * 64);
      return VA_WIDTH'(data_page[page]) + VA_WIDTH'(line * 64);
    endfunction

    // Pick data pages by the set half they fill (PA bit 12), so that at 4 ways no set holds
    // more lines of the scenario than it has ways and nothing is evicted
    function void pick_sweep_pages(int fresh_per_half, int warm_per_half, int extra_per_half = 0);
      int even[$];
      int odd[$];
      int total;
      for (int i = 0; i < DATA_PAGES; i++) begin
        if (data_page[i][12]) odd.push_back(i);
        else even.push_back(i);
      end
      total = fresh_per_half + warm_per_half + extra_per_half;
      if (even.size() < total || odd.size() < total)
        $fatal(1, "%s: too few data pages in one set half", knobs.test);
      for (int i = 0; i < fresh_per_half; i++) begin
        sweep_fresh_pages.push_back(even[i]);
        sweep_fresh_pages.push_back(odd[i]);
      end
      for (int i = fresh_per_half; i < fresh_per_half + warm_per_half; i++) begin
        sweep_warm_pages.push_back(even[i]);
        sweep_warm_pages.push_back(odd[i]);
      end

      // Add further new pages after the warm ones, so that the first pages keep their roles
      for (int i = fresh_per_half + warm_per_half; i < total; i++) begin
        sweep_fresh_pages.push_back(even[i]);
        sweep_fresh_pages.push_back(odd[i]);
      end
    endfunction

    // The next new line of the sweep
    function logic [VA_WIDTH-1:0] fresh_line(ref int fresh);
      if (fresh >= sweep_fresh_pages.size() * 64)
        $fatal(1, "%s: too few new lines for the closing wraps", knobs.test);
      fresh++;
      return sweep_line(sweep_fresh_pages[(fresh-1)/64], (fresh - 1) % 64);
    endfunction

    // A doubleword load and store built without random draws. The closing part of a sweep uses
    // them, so that it leaves the random stream, and with it the stimulus before it, unchanged.
    function prog_op_t fixed_load(logic [VA_WIDTH-1:0] va, int delay, int role);
      prog_op_t op;
      op = '{kind: KIND_LOAD, size: SIZE_DOUBLE, default: '0};
      op.pipe = -1;
      op.issue_gap = -1;
      op.va = va;
      op.base = va;
      op.operand_delay = delay;
      op.eager = delay == 0;
      op.check_kind = role;
      return op;
    endfunction

    function prog_op_t fixed_store(logic [VA_WIDTH-1:0] va, int address_delay, logic [XLEN-1:0] data);
      prog_op_t op;
      op = '{kind: KIND_STORE, size: SIZE_DOUBLE, default: '0};
      op.pipe = -1;
      op.issue_gap = -1;
      op.va = va;
      op.base = va;
      op.data = data;
      op.operand_delay = address_delay;
      return op;
    endfunction

    function prog_op_t sweep_load(logic [VA_WIDTH-1:0] va, bit first, int role);
      prog_op_t op;
      op = blank_op(KIND_LOAD);
      op.size = chance(50) ? SIZE_DOUBLE : SIZE_WORD;
      op.is_unsigned = op.size != SIZE_DOUBLE && chance(50);
      set_address(op, op.size == SIZE_DOUBLE ? va : va + VA_WIDTH'(4 * urange(0, 1)));
      op.operand_delay = first ? 0 : urange(1, knobs.issue_delay > 0 ? knobs.issue_delay : 1);
      op.eager = first;
      op.check_kind = role;
      return op;
    endfunction

    function prog_op_t sweep_store(logic [VA_WIDTH-1:0] va, int address_delay, int data_delay);
      prog_op_t op;
      op = blank_op(KIND_STORE);
      op.size = SIZE_DOUBLE;
      op.data = {$urandom, $urandom};
      set_address(op, va);
      op.operand_delay = address_delay;
      op.data_delay = data_delay;
      op.eager = address_delay == 0;
      stored_words.push_back({op.va[63:3], 3'd0});
      return op;
    endfunction

    function int lq_count(prog_op_t list[$]);
      int count;
      count = 0;
      foreach (list[i]) count += list[i].kind inside {KIND_LOAD, KIND_LR, KIND_SC, KIND_AMO};
      return count;
    endfunction

    function int sq_count(prog_op_t list[$]);
      int count;
      count = 0;
      foreach (list[i]) count += list[i].kind inside {KIND_STORE, KIND_SC, KIND_AMO, KIND_FENCE, KIND_FENCE_I, KIND_SFENCE};
      return count;
    endfunction

    // Rounds of loads that replay for a cold miss, a secondary miss, a bank conflict, a store
    // whose data is late, or an ordering violation. The LQ takes every load in program order, so
    // a few hundred loads wrap it several times and each round type meets every index.
    function void build_lq_sweep();
      logic [VA_WIDTH-1:0] cold;
      logic [VA_WIDTH-1:0] warm;
      logic [VA_WIDTH-1:0] twin;
      prog_op_t op;
      int fresh;
      int kind;
      int store_round;
      int position;
      int pads;
      bit first;
      bit at_end;
      bit last_turn;
      pick_sweep_pages(3, 1, fresh_pages > 3 ? fresh_pages - 3 : 0);
      foreach (sweep_warm_pages[i]) begin
        for (int line = 0; line < 64; line++) begin
          sweep_warm_lines.push_back(sweep_line(sweep_warm_pages[i], line));
          sweep_snoop_lines.push_back(data_page[sweep_warm_pages[i]] + PA_WIDTH'(64 * line));
        end
      end

      // Warm the lines that hits, bank pairs, forwarding and violations use
      foreach (sweep_warm_lines[i]) ops.push_back(sweep_load(sweep_warm_lines[i], 1'b1, CHECK_SWEEP_WARM));

      fresh = 0;
      for (int round = 0; round < knobs.rounds; round++) begin
        first = chance(first_pct);
        warm = sweep_warm_lines[urange(0, sweep_warm_lines.size() - 1)] + VA_WIDTH'(8 * urange(0, 7));

        // Pad the late-data variant with misses to one new line near the end of the LQ, so that
        // its violation's first load takes the last index after one wrap and index 0 after the
        // next, and the last entries still see loads that replay
        if (late_rounds != 0 && knobs.lq_entries > 0) begin
          position = lq_count(ops) % knobs.lq_entries;
          if (position == 0 || position + 4 >= knobs.lq_entries) begin
            cold = warm;
            if (position != 0 && fresh < sweep_fresh_pages.size() * 64) begin
              cold = sweep_line(sweep_fresh_pages[fresh / 64], fresh % 64);
              fresh++;
            end
            while (position != 0 && !(last_turn && position == knobs.lq_entries - 1)) begin
              ops.push_back(sweep_load(cold + VA_WIDTH'(8 * urange(0, 7)), 1'b1, CHECK_SWEEP_MISS));
              position = (position + 1) % knobs.lq_entries;
            end
            last_turn = !last_turn;
          end
        end

        // Every load takes the next LQ entry and a flush gives it back, so the loads of a round
        // sit at known indices. Put a violation on the last two entries and the first.
        at_end = knobs.lq_entries > 0 && (lq_count(ops) + 2) % knobs.lq_entries < 3;
        kind = at_end ? 3 : round % 4;

        // Choose the store round. The late-data variant gives its regular store rounds to late
        // data, data in the load's TLB stage and an address in its AG stage in turn, and keeps the
        // violations at the ends of the LQ, where the re-execute requests are counted.
        if (late_rounds != 0 && at_end) store_round = 3;
        else if (round % 12 == 3) store_round = 0;
        else if (round % 12 == 7) store_round = 1;
        else if (late_rounds != 0 && round % 12 == 11) store_round = 2;
        else store_round = 3;
        case (kind)
          0, 2: begin
            if (fresh < sweep_fresh_pages.size() * 64) begin
              cold = sweep_line(sweep_fresh_pages[fresh / 64], fresh % 64);
              fresh++;
            end else cold = warm;
            ops.push_back(sweep_load(cold + VA_WIDTH'(8 * urange(0, 7)), first, CHECK_SWEEP_MISS));
            ops.push_back(sweep_load(cold + VA_WIDTH'(8 * urange(0, 7)), first, CHECK_SWEEP_MISS));
            ops.push_back(sweep_load(cold + VA_WIDTH'(8 * urange(0, 7)), first, CHECK_SWEEP_MISS));
            ops.push_back(sweep_load(warm, first, CHECK_SWEEP_HIT));
          end
          1: begin
            // Same bank, another set, on both pipes in one cycle
            twin = warm ^ 64'h40;
            op = sweep_load(warm, first, CHECK_SWEEP_BANK);
            op.pipe = 0;
            ops.push_back(op);
            op = sweep_load(twin, 1'b0, CHECK_SWEEP_BANK);
            op.operand_delay = 0;
            op.pipe = 1;
            op.issue_gap = 0;
            ops.push_back(op);
            ops.push_back(sweep_load(warm ^ 64'h80, first, CHECK_SWEEP_HIT));
          end
          default: begin
            case (store_round)
              0: begin
                // Store data arrives late, so the load waits for it
                ops.push_back(sweep_store(warm, 0, 10 + urange(0, 6)));
                ops.push_back(sweep_load(warm, first, CHECK_SWEEP_FORWARD));
              end
              1: begin
                // Store data issued in the load's TLB stage
                ops.push_back(sweep_store(warm, 0, 1));
                ops.push_back(sweep_load(warm, 1'b1, CHECK_SWEEP_FORWARD));
              end
              2: begin
                // Store address resolving in the load's AG stage
                ops.push_back(sweep_store(warm, 0, 0));
                op = sweep_load(warm, 1'b1, CHECK_SWEEP_FORWARD);
                op.operand_delay = 2;
                ops.push_back(op);
              end
              default: begin
                // Store address resolves after the younger loads of its bytes have completed
                ops.push_back(sweep_store(warm, 16 + urange(0, 8), 0));
                ops.push_back(sweep_load(warm, 1'b1, CHECK_SWEEP_VIOLATION));
                ops.push_back(sweep_load(warm, first, CHECK_SWEEP_VIOLATION));
              end
            endcase
            ops.push_back(sweep_load(warm ^ 64'h100, first, CHECK_SWEEP_HIT));
          end
        endcase
      end

      // Close with two violations, the first with its first load on the last index and the
      // second on index 0. Hits fill the LQ up to the violation, and the store's address waits a
      // cycle for each of them, because they issue ahead of the violation's loads. The first hit
      // issues only after the store has resolved, so that a live load is older than the one that
      // the re-execute request names.
      for (int turn = 0; turn < 2 && close_wraps > 0; turn++) begin
        position = lq_count(ops) % knobs.lq_entries;
        pads = ((turn == 0 ? knobs.lq_entries - 1 : 0) - position + knobs.lq_entries) % knobs.lq_entries;
        if (pads < 3) pads += knobs.lq_entries;
        for (int pad = 0; pad < pads; pad++) begin
          op = fixed_load(sweep_warm_lines[2+pad%64] + VA_WIDTH'(8 * (pad % 8)), 0, CHECK_SWEEP_CLOSE);
          if (pad == 0) begin
            op.operand_delay = 40 + 2 * pads;
            op.eager = 1'b0;
          end
          ops.push_back(op);
        end
        ops.push_back(fixed_store(sweep_warm_lines[turn], 20 + pads, 64'hc105_e000_0000_0000 + XLEN'(turn)));
        ops.push_back(fixed_load(sweep_warm_lines[turn], 0, CHECK_SWEEP_CLOSE));
        ops.push_back(fixed_load(sweep_warm_lines[turn], 0, CHECK_SWEEP_CLOSE));
      end

      // Then close with whole wraps of the LQ in which every load misses, two to each new line.
      // The loads issue in the cycle after dispatch in even wraps and one to three cycles later in
      // odd ones, so that every index meets both kinds of replay whatever the rounds left. Each
      // pair of loads of an even wrap, and every eighth load of an odd one, waits for an empty
      // ROB. Replays of earlier misses would otherwise hold the pipes, and the third load of a
      // dispatch cycle finds no free pipe in the next. The core model does not flush from these
      // loads, so that their replays are not discarded.
      for (int i = 0; i < close_wraps * knobs.lq_entries; i++) begin
        if (i % 2 == 0) cold = fresh_line(fresh);
        first = (i / knobs.lq_entries) % 2 == 0;
        op = fixed_load(cold + VA_WIDTH'(8 * (i % 8)), first ? 0 : 1 + i % 3, CHECK_SWEEP_CLOSE);
        op.barrier = i % (first ? 2 : 8) == 0;
        ops.push_back(op);
      end
    endfunction

    // Rounds that fill the SQ behind a held load, with a load after every fourth store that
    // reads that store's doubleword, and lines stored two and three times. The number of stores
    // changes from round to round, so the oldest and youngest stores of a round move through
    // every SQ index. Each round stores to a new page, so the store buffer waits for GetMs and
    // fills while the L2 snoops the stored lines.
    function void build_sq_sweep();
      logic [VA_WIDTH-1:0] line_va;
      logic [VA_WIDTH-1:0] targets[$];
      prog_op_t op;
      int page;
      int count;
      int line;
      bit across;
      if (knobs.sq_entries <= 0) $fatal(1, "%s needs the SQ size", knobs.test);
      pick_sweep_pages(7, 0);
      for (int round = 0; round < knobs.rounds; round++) begin
        page = sweep_fresh_pages[round % sweep_fresh_pages.size()];
        count = knobs.sq_entries - (round * 3) % 7;

        // Hold the round's stores from commit until the SQ has filled
        op = sweep_load(sweep_line(page, 63), 1'b0, CHECK_SWEEP_HOLD);
        op.operand_delay = 40 + 2 * knobs.sq_entries;
        ops.push_back(op);

        targets.delete();
        for (int i = 0; i < count; i++) begin
          // Two or three stores to each line, some to one doubleword. The store that takes SQ
          // index 0 writes the doubleword of the store before it, on the last index.
          line = (i / 3) % 48;
          across = i > 0 && sq_count(ops) % knobs.sq_entries == 0;
          if (!across)
            line_va = sweep_line(page, line) + VA_WIDTH'(8 * (i % 3 == 2 ? 0 : urange(0, 7)));
          op = sweep_store(line_va, 0, 0);
          op.check_kind = CHECK_SWEEP_STORE;
          ops.push_back(op);
          sweep_snoop_lines.push_back(data_page[page] + PA_WIDTH'(64 * line));
          targets.push_back(line_va);
          if (i % 4 == 0 || i == count - 1 || across) begin
            op = sweep_load(line_va, 1'b0, CHECK_SWEEP_FORWARD);
            op.operand_delay = 6;
            ops.push_back(op);
          end
        end

        // Loads of bytes that several stores of the round wrote
        for (int i = 0; i < 4; i++) begin
          op = sweep_load({targets[urange(0, targets.size() - 1)][63:3], 3'd0}, 1'b0, CHECK_SWEEP_FORWARD);
          op.operand_delay = 2;
          ops.push_back(op);
        end
      end
    endfunction
