// Flushes with the LQ and MSHRs full

    localparam int FlushPages = 20;

    int full_flush;

    function void read_flush_knobs();
      void'($value$plusargs("full_flush=%d", full_flush));
    endfunction

    // Aligned byte offset within a line for an access of the given size
    function int aligned_offset(mem_size_e size);
      return 8 * urange(0, 7) + size_bytes(size) * urange(0, 8 / size_bytes(size) - 1);
    endfunction

    // Loads to lines that the hart does not hold, two or three to most lines, with stores to the
    // same lines and to recent ones between them. The lines lie in the lowest physical pages of
    // the data region, which the other agent snoops, and the walk over them is longer than the
    // L1 holds, so lines met again have mostly been evicted.
    function void build_flush_full();
      logic [VA_WIDTH-1:0] lines[$];
      logic [PA_WIDTH-1:0] physical[$];
      bit stored[logic [PA_WIDTH-1:0]];
      prog_op_t op;
      int next;
      int slot;
      int target;

      // Walk the pages in physical order, so that neighbouring lines of the walk fill
      // neighbouring sets
      for (int frame = 0; frame < FlushPages; frame++) begin
        for (int page = 0; page < DATA_PAGES; page++) begin
          if (data_page[page] != DATA_BASE + PA_WIDTH'(frame * 4096)) continue;
          for (int line = 0; line < 64; line++) begin
            lines.push_back(sweep_line(page, line));
            physical.push_back(data_page[page] + PA_WIDTH'(64 * line));
          end
        end
      end
      agent_base  = DATA_BASE;
      agent_lines = FlushPages * 64;

      next = urange(0, lines.size() - 1);
      slot = next;
      for (int i = 0; i < knobs.ops; i++) begin
        // Move to a new line after one to three loads
        if (i == 0 || chance(50)) begin
          slot = next;
          next = (next + 1) % lines.size();
        end
        op = blank_op(KIND_LOAD);
        op.size = mem_size_e'(urange(0, 3));
        op.is_unsigned = op.size != SIZE_DOUBLE && chance(50);
        if (chance(70)) op.operand_delay = 0;
        set_address(op, lines[slot] + VA_WIDTH'(aligned_offset(op.size)));
        ops.push_back(op);

        // Store to the line of the load or to one of the last few lines
        if (chance(knobs.store_pct)) begin
          target = chance(50) ? slot : (slot + lines.size() - urange(1, 8)) % lines.size();
          op = blank_op(KIND_STORE);
          op.size = mem_size_e'(urange(0, 3));
          op.data = {$urandom, $urandom};
          set_address(op, lines[target] + VA_WIDTH'(aligned_offset(op.size)));
          stored_words.push_back({op.va[63:3], 3'd0});
          if (!stored.exists(physical[target])) begin
            stored[physical[target]] = 1'b1;
            store_lines.push_back(physical[target]);
          end
          ops.push_back(op);
        end
      end
    endfunction
