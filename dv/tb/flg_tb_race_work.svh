// Flush race and store-buffer drain scenarios

    string race_case;
    int rob_skip;
    int race_min;
    int race_sides;
    int race_offsets[$];
    int race_required[$];
    int drain_lines;
    int drain_bound_round;
    int drain_snoop_pct;

    function void read_race_knobs();
      race_case = "";
      race_min = 3;
      drain_lines = 24;
      // One drain round at 2 MSHRs: a tag probe grant and answer, the MSHR bound and a line of 16
      // lane writes, each taken within 2 cycles
      drain_bound_round = 5 + 665 + 16 * 2;
      void'($value$plusargs("race_case=%s", race_case));
      void'($value$plusargs("rob_skip=%d", rob_skip));
      void'($value$plusargs("race_min=%d", race_min));
      void'($value$plusargs("drain_lines=%d", drain_lines));
      void'($value$plusargs("drain_snoop_pct=%d", drain_snoop_pct));
    endfunction

    // Line n of data page p, by virtual address
    function logic [VA_WIDTH-1:0] race_line(int page, int line);
      return DATA_VA + VA_WIDTH'(page * 4096 + line * 64);
    endfunction

    function prog_op_t race_load(logic [VA_WIDTH-1:0] va, int delay, int role);
      prog_op_t op;
      op = blank_op(KIND_LOAD);
      op.size = chance(50) ? SIZE_DOUBLE : SIZE_WORD;
      op.is_unsigned = op.size != SIZE_DOUBLE && chance(50);
      set_address(op, op.size == SIZE_DOUBLE ? va : va + VA_WIDTH'(4 * urange(0, 1)));
      op.operand_delay = delay;
      op.check_kind = role;
      return op;
    endfunction

    // Offsets of the flush from the anchor of each case, and the sides of the flush point
    function void plan_race_sweep();
      case (race_case)
        "violation", "exposed": begin
          race_offsets = '{-2, -1, 0, 1, 2};
          race_required = '{0, 1, 2};
          race_sides = 3;
        end
        "forward": begin
          race_offsets = '{1, 2, 3, 4, 5, 6};
          race_required = '{2, 3, 4};
          race_sides = 3;
        end
        "miss", "mispredict": begin
          race_offsets = '{1, 2, 3, 4, 5, 6};
          race_required = '{3, 4, 5};
          race_sides = 2;
        end
        "bank": begin
          race_offsets = '{1, 2, 3, 4, 5, 6};
          race_required = '{3, 4, 5};
          race_sides = 3;
        end
        default: $fatal(1, "unknown race_case %s", race_case);
      endcase
    endfunction

    // One round per flush offset and side, each on lines of its own. The operation that the
    // flush request or cancel concerns is tagged CHECK_RACE_NAMED, the one older than it
    // CHECK_RACE_OLDER (or CHECK_RACE_GATED) and the one younger CHECK_RACE_YOUNGER. The older
    // store or load is a doubleword at the target, so the named load always overlaps it.
    function void build_flush_race();
      logic [VA_WIDTH-1:0] target;
      logic [VA_WIDTH-1:0] twin;
      logic [VA_WIDTH-1:0] other;
      logic [VA_WIDTH-1:0] cold;
      prog_op_t op;
      int page;
      int slot;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      if (knobs.rounds > DATA_PAGES * 7) $fatal(1, "%s has at most %0d rounds", knobs.test, DATA_PAGES * 7);
      plan_race_sweep();
      if (rob_skip == 0) rob_skip = 48;
      for (int round = 0; round < knobs.rounds; round++) begin
        page = round % DATA_PAGES;
        slot = round / DATA_PAGES;
        target = race_line(page, 8 * slot) + VA_WIDTH'(8 * urange(0, 7));
        twin = target ^ 64'h40;
        other = race_line(page, 8 * slot + 2) + VA_WIDTH'(8 * urange(0, 7));
        cold = race_line(page, 8 * slot + 4) + VA_WIDTH'(8 * urange(0, 7));

        // Bring the lines and the page into the L1 and the DTLB
        ops.push_back(isolated_load(target, -1, 0));
        ops.push_back(isolated_load(other, -1, 0));
        if (race_case == "bank") ops.push_back(isolated_load(twin, -1, 0));

        // Hold the older operation of the round from commit with a slow load ahead of it
        if (race_case inside {"violation", "exposed"}) begin
          op = isolated_load(other, -1, 0);
          op.operand_delay = race_case == "violation" ? 40 : 90;
          op.check_kind = CHECK_RACE_HOLD;
          ops.push_back(op);
        end

        case (race_case)
          "violation": begin
            op = blank_op(KIND_STORE);
            set_address(op, target);
            op.data = {$urandom, $urandom};
            op.operand_delay = 14;
            op.data_delay = 0;
            op.check_kind = CHECK_RACE_OLDER;
            stored_words.push_back(target);
            ops.push_back(op);
            ops.push_back(race_load(target, 0, CHECK_RACE_NAMED));
          end
          "exposed": begin
            op = blank_op(KIND_LOAD);
            set_address(op, target);
            op.operand_delay = 0;
            op.check_kind = CHECK_RACE_GATED;
            ops.push_back(op);
            ops.push_back(race_load(target, 0, CHECK_RACE_NAMED));
          end
          "forward": begin
            op = isolated_load(cold, -1, 0);
            op.check_kind = CHECK_RACE_HOLD;
            ops.push_back(op);
            op = blank_op(KIND_STORE);
            set_address(op, target);
            op.data = {$urandom, $urandom};
            op.operand_delay = 0;
            op.data_delay = 0;
            op.urgent = 1'b1;
            op.check_kind = CHECK_RACE_OLDER;
            stored_words.push_back(target);
            ops.push_back(op);
            ops.push_back(race_load(target, 6, CHECK_RACE_NAMED));
          end
          "miss", "mispredict": begin
            op = race_load(race_case == "miss" ? cold : target, 0, CHECK_RACE_NAMED);
            op.barrier = 1'b1;
            ops.push_back(op);
          end
          default: begin
            op = isolated_load(target, 0, 0);
            op.operand_delay = 2;
            op.check_kind = CHECK_RACE_OLDER;
            ops.push_back(op);
            op = blank_op(KIND_LOAD);
            set_address(op, twin);
            op.pipe = 1;
            op.issue_gap = 0;
            op.check_kind = CHECK_RACE_NAMED;
            ops.push_back(op);
          end
        endcase
        ops.push_back(race_load(other, race_case == "forward" ? 6 : 0, CHECK_RACE_YOUNGER));
      end
    endfunction

    // Rounds of stores to more lines than the store buffer holds, every fifth to the line of the
    // store before it, then an aq or rl AMO or a fence. Rounds store to a new page and then again
    // to the same lines, which the hart then holds in M. No load runs until the round closes, so
    // the MSHRs serve only the store buffer and the atomic. The testbench asks the other agent
    // to take some of the lines while the stores wait in the store buffer.
    function void build_sb_drain_race();
      logic [VA_WIDTH-1:0] line_va;
      prog_op_t op;
      int page;
      int line;
      if (!translating()) $fatal(1, "%s needs translation", knobs.test);
      if (knobs.rounds > 2 * DATA_PAGES) $fatal(1, "%s has at most %0d rounds", knobs.test, 2 * DATA_PAGES);
      if (drain_lines > 60) $fatal(1, "%s stores to at most 60 lines a round", knobs.test);
      for (int round = 0; round < knobs.rounds; round++) begin
        page = round / 2;
        ops.push_back(isolated_load(race_line(page, 63), -1, 0));
        for (int i = 0; i < drain_lines; i++) begin
          op = blank_op(KIND_STORE);
          op.size = i % 4 == 3 ? SIZE_BYTE : SIZE_DOUBLE;
          op.data = {$urandom, $urandom};
          line = i - (i % 5 == 4 ? 1 : 0);
          line_va = race_line(page, line);
          set_address(op, line_va + VA_WIDTH'(8 * urange(0, 7) + (op.size == SIZE_BYTE ? urange(0, 7) : 0)));
          op.operand_delay = 0;
          op.data_delay = 0;
          op.barrier = i == 0;
          op.check_kind = CHECK_DRAIN_STORE;
          stored_words.push_back({op.va[63:3], 3'd0});
          if (i % 5 != 4 && round % 2 == 0) store_lines.push_back(data_page[page] + PA_WIDTH'(64 * line));
          ops.push_back(op);
        end

        // Close the round with an atomic or a fence that waits for the store buffer, each kind
        // after new lines and after lines held in M
        case ((round + round / 2) % 4)
          0, 2: begin
            op = blank_op(KIND_AMO);
            op.size = chance(50) ? SIZE_DOUBLE : SIZE_WORD;
            op.amo_op = chance(50) ? AMO_ADD : AMO_SWAP;
            op.aq = round % 3 != 1;
            op.rl = round % 3 != 0;
            op.data = {$urandom, $urandom};
            set_address(op, race_line(page, urange(0, drain_lines - 1)) + VA_WIDTH'(8 * urange(0, 7)));
            stored_words.push_back({op.va[63:3], 3'd0});
          end
          1: begin
            op = blank_op(KIND_FENCE);
            op.pred = 4'b0011;
            op.succ = 4'b0011;
          end
          default: begin
            op = blank_op(KIND_FENCE);
            op.pred = 4'b0001;
            op.succ = 4'b0010;
          end
        endcase
        op.operand_delay = 0;
        op.data_delay = 0;
        op.check_kind = CHECK_DRAIN_CLOSE;
        ops.push_back(op);
        ops.push_back(race_load(race_line(page, 0), 0, 0));
      end
    endfunction
