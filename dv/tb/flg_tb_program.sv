// Program trace replay

package flg_tb_program_pkg;
  import flg_pkg::*;
  import flg_tb_pkg::*;

  localparam int LineBits = LINE_BYTES * 8;

  // One memory operation of a traced program, in program order
  typedef struct {
    mem_kind_e kind;
    mem_size_e size;
    bit is_unsigned;
    logic [XLEN-1:0] addr;
    logic [XLEN-1:0] data;
    logic [XLEN-1:0] value;
    logic [AMO_OP_WIDTH-1:0] amo_op;
    bit aq;
    bit rl;
    logic [FENCE_SET_WIDTH-1:0] pred;
    logic [FENCE_SET_WIDTH-1:0] succ;
    bit tso;
    logic [XLEN-1:0] pc;
  } trace_op_t;

  class flg_program_trace;
    string name;
    string path;
    trace_op_t ops[$];
    logic [PA_WIDTH-1:0] region_base;
    int region_bytes;
    logic [LineBits-1:0] initial_lines[logic [PA_WIDTH-1:0]];
    logic [LineBits-1:0] final_lines[logic [PA_WIDTH-1:0]];
    int declared_ops;
    int committed;
    int checked_values;
    int faults;
    bit loaded;

    // Accept only hex digits and spaces after the keyword, because $sscanf reads x, z and ? as digits
    function bit plain_fields(string line, int first);
      for (int i = first; i < line.len(); i++)
      if (!(line[i] inside {" ", "\t"} || (line[i] >= "0" && line[i] <= "9") ||
            (line[i] >= "a" && line[i] <= "f")))
        return 1'b0;
      return 1'b1;
    endfunction

    // Read the trace named by +program= from +program_dir= (build/programs by default)
    function bit load(flg_tb_env env);
      string directory;
      string line;
      string word;
      int file;
      int number;
      int fields;
      bit ended;
      logic [XLEN-1:0] address;
      logic [LineBits-1:0] content;
      int unsigned kind;
      int unsigned size;
      int unsigned is_unsigned;
      int unsigned amo_op;
      int unsigned aq;
      int unsigned rl;
      int unsigned tso;
      logic [FENCE_SET_WIDTH-1:0] pred;
      logic [FENCE_SET_WIDTH-1:0] succ;
      trace_op_t op;

      if (!$value$plusargs("program=%s", name)) begin
        env.error("no +program= given for the program scenario");
        return 1'b0;
      end
      directory = "build/programs";
      void'($value$plusargs("program_dir=%s", directory));
      path = {directory, "/", name, ".trace"};
      file = $fopen(path, "r");
      if (file == 0) begin
        env.error($sformatf("cannot open %s; run scripts/program_traces.py", path));
        return 1'b0;
      end

      number = 0;
      ended  = 1'b0;
      while ($fgets(
          line, file
      ) > 0) begin
        number++;
        if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
        if (line.len() == 0 || line[0] == "#") continue;
        void'($sscanf(line, "%s", word));
        if (word inside {"region", "init", "final", "op"} && !plain_fields(line, word.len())) break;
        if (word == "program") begin
          fields = $sscanf(line, "program %s %d", word, declared_ops);
          if (fields != 2) break;
        end else if (word == "region") begin
          fields = $sscanf(line, "region %h %h", address, region_bytes);
          if (fields != 2) break;
          region_base = PA_WIDTH'(address);
        end else if (word == "init" || word == "final") begin
          fields = $sscanf(line, "%s %h %h", word, address, content);
          if (fields != 3 || address[LINE_OFFSET_WIDTH-1:0] != 0) break;
          if (word == "init") initial_lines[PA_WIDTH'(address)] = content;
          else final_lines[PA_WIDTH'(address)] = content;
        end else if (word == "op") begin
          fields = $sscanf(
              line,
              "op %d %d %d %h %h %h %d %d %d %h %h %d %h",
              kind,
              size,
              is_unsigned,
              op.addr,
              op.data,
              op.value,
              amo_op,
              aq,
              rl,
              pred,
              succ,
              tso,
              op.pc
          );
          if (fields != 13 || kind > KIND_FENCE || size > 3) break;
          op.kind = mem_kind_e'(kind);
          op.size = mem_size_e'(size);
          op.is_unsigned = is_unsigned != 0;
          op.amo_op = AMO_OP_WIDTH'(amo_op);
          op.aq = aq != 0;
          op.rl = rl != 0;
          op.pred = pred;
          op.succ = succ;
          op.tso = tso != 0;
          ops.push_back(op);
        end else if (word == "end") begin
          ended = 1'b1;
          break;
        end else break;
      end
      $fclose(file);

      // Refuse a trace that stopped early or disagrees with its own header
      if (!ended) begin
        env.error($sformatf("%s:%0d: line not understood or trace cut short", path, number));
        return 1'b0;
      end
      if (ops.size() != declared_ops || ops.size() == 0) begin
        env.error($sformatf(
                  "%s holds %0d operations, its header says %0d", path, ops.size(), declared_ops));
        return 1'b0;
      end
      if (region_bytes <= 0 || initial_lines.size() != region_bytes / LINE_BYTES ||
          final_lines.size() != initial_lines.size()) begin
        env.error($sformatf(
                  "%s: region of %0d bytes with %0d initial and %0d final lines",
                  path,
                  region_bytes,
                  initial_lines.size(),
                  final_lines.size()
                  ));
        return 1'b0;
      end
      loaded = replay(env);
      return loaded;
    endfunction

    // Replay the trace on the initial image, so that a parse or AMO fault here is not blamed on the block
    function bit replay(flg_tb_env env);
      logic [7:0] memory[logic [PA_WIDTH-1:0]];
      logic [XLEN-1:0] raw;
      logic [XLEN-1:0] expected;
      logic [PA_WIDTH-1:0] pa;
      int bytes;
      int mismatches;
      foreach (initial_lines[line])
      for (int b = 0; b < LINE_BYTES; b++) memory[line+PA_WIDTH'(b)] = initial_lines[line][8*b+:8];
      mismatches = 0;
      foreach (ops[i]) begin
        if (ops[i].kind == KIND_FENCE) continue;
        pa = PA_WIDTH'(ops[i].addr);
        bytes = size_bytes(ops[i].size);
        raw = '0;
        for (int b = 0; b < bytes; b++) begin
          if (!memory.exists(pa + PA_WIDTH'(b))) begin
            env.error($sformatf("%s leaves the data region", describe(i)));
            return 1'b0;
          end
          raw[8*b+:8] = memory[pa+PA_WIDTH'(b)];
        end
        expected = raw;
        if (!ops[i].is_unsigned && bytes < 8 && raw[8*bytes-1])
          expected = raw | ~((64'd1 << (8 * bytes)) - 1);
        if (ops[i].kind inside {KIND_LOAD, KIND_LR, KIND_AMO} && expected != ops[i].value) begin
          mismatches++;
          if (mismatches <= 4)
            env.error($sformatf(
                      "%s reads %h in the replayed trace, which lists %h",
                      describe(
                          i
                      ),
                      expected,
                      ops[i].value
                      ));
        end
        if (ops[i].kind == KIND_STORE || (ops[i].kind == KIND_SC && ops[i].value == 0))
          for (int b = 0; b < bytes; b++) memory[pa+PA_WIDTH'(b)] = ops[i].data[8*b+:8];
        if (ops[i].kind == KIND_AMO) begin
          raw = amo_result(ops[i].amo_op, ops[i].size, expected, ops[i].data);
          for (int b = 0; b < bytes; b++) memory[pa+PA_WIDTH'(b)] = raw[8*b+:8];
        end
      end
      foreach (final_lines[line])
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (memory[line+PA_WIDTH'(b)] != final_lines[line][8*b+:8]) begin
          mismatches++;
          if (mismatches <= 4)
            env.error($sformatf(
                      "the replayed trace leaves %h at %h, its final memory has %h",
                      memory[line+PA_WIDTH'(b)],
                      line + PA_WIDTH'(b),
                      final_lines[line][8*b+:8]
                      ));
        end
      end
      return mismatches == 0;
    endfunction

    // Replace the workload with the program's operations and its memory image
    function void apply(flg_tb_env env);
      prog_op_t op;
      env.workload.ops.delete();
      env.workload.stored_words.delete();
      foreach (ops[i]) begin
        op = env.workload.blank_op(ops[i].kind);
        op.size = ops[i].size;
        op.is_unsigned = ops[i].is_unsigned;
        op.data = ops[i].data;
        op.amo_op = ops[i].amo_op;
        op.aq = ops[i].aq;
        op.rl = ops[i].rl;
        op.pred = ops[i].pred;
        op.succ = ops[i].succ;
        op.tso = ops[i].tso;
        op.pc = ops[i].pc;

        // Give atomics their plain address and other accesses a random base and offset
        if (ops[i].kind inside {KIND_LR, KIND_SC, KIND_AMO}) begin
          op.va = ops[i].addr;
          op.base = ops[i].addr;
          op.offset = '0;
        end else if (ops[i].kind != KIND_FENCE) begin
          env.workload.set_address(op, ops[i].addr);
        end
        env.workload.ops.push_back(op);
      end

      // Close with a full fence so that the store buffer drains before the read-back
      op = env.workload.blank_op(KIND_FENCE);
      op.pred = 4'b0011;
      op.succ = 4'b0011;
      env.workload.ops.push_back(op);

      foreach (initial_lines[line]) begin
        for (int b = 0; b < LINE_BYTES; b++)
        env.reference.write_byte(line + PA_WIDTH'(b), initial_lines[line][8*b+:8]);
        env.workload.touched_lines.push_back(line);
        env.workload.store_lines.push_back(line);
      end
      $display("program %s: %0d operations, data region %h of %0d bytes", name, ops.size(),
               region_base, region_bytes);
    endfunction

    function string describe(int index);
      return $sformatf(
          "program %s operation %0d (%s %s at %h, pc %h)",
          name,
          index,
          ops[index].kind.name(),
          ops[index].size.name(),
          ops[index].addr,
          ops[index].pc
      );
    endfunction

    // Check one operation at the head of the ROB against the trace
    function void check_commit(flg_tb_env env, int index, bit fault, logic [CAUSE_WIDTH-1:0] cause,
                               logic [XLEN-1:0] data);
      if (!loaded) return;
      if (fault) begin
        faults++;
        env.error($sformatf(
                  "%s faulted with cause %0d, which the simulator executed",
                  index < ops.size() ? describe(
                      index
                  ) : "the closing fence",
                  cause
                  ));
        return;
      end
      committed++;
      if (index >= ops.size()) return;

      // Compare the value written to the destination register
      if (ops[index].kind inside {KIND_LOAD, KIND_LR, KIND_SC, KIND_AMO}) begin
        checked_values++;
        if (data !== ops[index].value)
          env.error($sformatf(
                    "%s returned %h, the trace has %h", describe(index), data, ops[index].value));
      end

    endfunction

    // Write what a committed SC or AMO stored into the reference memory
    // The value comes from the trace, not from the reference memory, so that writing it again after
    // a reference model that applies atomics itself changes nothing.
    function void update_reference(flg_tb_env env, int index);
      logic [XLEN-1:0] written;
      if (!loaded || index >= ops.size()) return;
      if (ops[index].kind == KIND_SC && ops[index].value == 0) written = ops[index].data;
      else if (ops[index].kind == KIND_AMO)
        written = amo_result(ops[index].amo_op, ops[index].size, ops[index].value, ops[index].data);
      else return;
      for (int b = 0; b < size_bytes(ops[index].size); b++)
      env.reference.write_byte(PA_WIDTH'(ops[index].addr) + PA_WIDTH'(b), written[8*b+:8]);
    endfunction

    // Close the run: every operation committed once and nothing faulted
    function void summarize(flg_tb_env env);
      if (!loaded) return;
      $display("program %s: %0d of %0d operations committed, %0d values compared, %0d faults",
               name, committed, ops.size() + 1, checked_values, faults);
      if (committed != ops.size() + 1)
        env.error($sformatf(
                  "%0d operations committed, the program has %0d and a closing fence",
                  committed,
                  ops.size()
                  ));
    endfunction
  endclass

  flg_program_trace program_trace;

endpackage
