// Multi-hart testbench classes

package flg_tb_mh_pkg;
  import flg_pkg::*;
  import flg_tb_pkg::*;

  localparam int MAX_HARTS = 4;
  localparam int REGISTERS = 16;
  localparam int NO_REGISTER = -1;

  // Shared region of the multi-hart tests, mapped one to one in every hart
  localparam logic [VA_WIDTH-1:0] SHARED_VA = 64'h0000_0015_0000_0000;
  localparam logic [PA_WIDTH-1:0] SHARED_BASE = 56'h0000_C000_0000;
  localparam int SHARED_PAGES = 64;
  localparam int SHARED_LINES = SHARED_PAGES * 64;

  // Pages for the atomic fault cases
  localparam logic [VA_WIDTH-1:0] READ_ONLY_VA = 64'h0000_0016_0000_0000;
  localparam logic [VA_WIDTH-1:0] CLEAN_VA = 64'h0000_0016_0000_1000;
  localparam logic [VA_WIDTH-1:0] UNCACHED_VA = 64'h0000_0016_0000_2000;
  localparam logic [VA_WIDTH-1:0] IO_VA = 64'h0000_0016_0000_3000;
  localparam logic [VA_WIDTH-1:0] ERROR_VA = 64'h0000_0016_0000_4000;
  localparam logic [VA_WIDTH-1:0] UNMAPPED_VA = 64'h0000_0016_0000_5000;
  localparam logic [PA_WIDTH-1:0] READ_ONLY_PA = 56'h0000_C010_0000;
  localparam logic [PA_WIDTH-1:0] CLEAN_PA = 56'h0000_C010_1000;
  localparam logic [PA_WIDTH-1:0] UNCACHED_PA = 56'h0000_2000_0000;
  localparam logic [PA_WIDTH-1:0] IO_PA = 56'h0000_1000_0000;

  // One instruction of a hart program
  typedef struct {
    mem_kind_e kind;
    bit is_branch;
    mem_size_e size;
    bit is_unsigned;
    int location;
    int offset;
    logic [VA_WIDTH-1:0] va;
    int dest;
    int source;
    logic [XLEN-1:0] immediate;
    int address_dependence;
    int data_dependence;
    amo_op_e amo_op;
    bit aq;
    bit rl;
    logic [FENCE_SET_WIDTH-1:0] pred;
    logic [FENCE_SET_WIDTH-1:0] succ;
    bit tso;
    bit branch_on_zero;
    bit predict_taken;
    int target;
    int pipe;
    int delay;
    int source_line;
  } mh_op_t;

  // What a hart saw when it committed one operation
  typedef struct {
    int hart;
    mh_op_t op;
    logic [PA_WIDTH-1:0] pa;
    logic [XLEN-1:0] result;
    logic [XLEN-1:0] store_value;
    bit fault;
    logic [CAUSE_WIDTH-1:0] cause;
    logic [XLEN-1:0] tval;
    longint cycle;
  } mh_commit_t;

  // L2 memory write taken from an L1, in the order the L2 serialized them
  typedef struct {
    longint cycle;
    int hart;
    logic [LINE_ADDR_WIDTH-1:0] line;
    logic [2*BEAT_WIDTH-1:0] data;
  } memory_write_t;

  function automatic int size_of(mem_size_e size);
    return 1 << size;
  endfunction

  function automatic logic [PA_WIDTH-1:0] line_of(logic [PA_WIDTH-1:0] pa);
    return {pa[PA_WIDTH-1:LINE_OFFSET_WIDTH], {LINE_OFFSET_WIDTH{1'b0}}};
  endfunction

  // Per-hart control block shared by the orchestrator and one core
  class flg_hart_ctl;
    int hart;
    mh_op_t code[$];
    logic [VA_WIDTH-1:0] location_va[$];
    bit run;
    int generation;
    int start_delay;
    bit busy;
    logic [XLEN-1:0] registers[REGISTERS];
    int issue_delay;
    int committed;
    int flushes;
    int flush_requests;
    int mispredicts;
    int traps;
    mh_commit_t trap_log[$];
    longint atomic_writebacks[$];
    longint store_commits[$];
    longint start_cycle;
    longint finish_cycle;

    function new(int hart_in);
      hart = hart_in;
    endfunction

    // Hand a program to the core, to start after the given number of cycles
    function void launch(mh_op_t code_in[$], logic [VA_WIDTH-1:0] va_in[$], int delay);
      code = code_in;
      location_va = va_in;
      foreach (registers[i]) registers[i] = '0;
      start_delay = delay;
      atomic_writebacks.delete();
      store_commits.delete();
      generation++;
      busy = 1'b1;
      run  = 1'b1;
    endfunction
  endclass

  // Litmus test read from a case file
  class flg_litmus;
    string path;
    string name;
    int harts;
    string locations[$];
    bit atomic_location[$];
    logic [XLEN-1:0] initial_values[$];
    mh_op_t programs[MAX_HARTS][$];
    string observables[$];
    int observe_hart[$];
    int observe_register[$];
    int observe_location[$];
    bit pattern_any[$];
    logic [XLEN-1:0] pattern_value[$];
    int patterns;
    int iterations;
    int skew;
    int sweep_hart;
    int sweep_min;
    int sweep_max;
    int warm_percent;
    int watchdog;
    int latency_min;
    int latency_max;
    bit snoop_bound;
    bit adjacent;
    int line_number;
    int labels[MAX_HARTS][string];
    int pending_targets[MAX_HARTS][$];
    string pending_labels[MAX_HARTS][$];

    function new();
      harts = 0;
      iterations = 100;
      skew = 20;
      sweep_hart = -1;
      warm_percent = 50;
      watchdog = 20000;
      latency_min = -1;
      latency_max = -1;
    endfunction

    function void fail(string text);
      $fatal(1, "%s:%0d: %s", path, line_number, text);
    endfunction

    function void split(string text, ref string tokens[$]);
      string token;
      tokens.delete();
      token = "";
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == "#") break;
        if (text[i] == " " || text[i] == "\t" || text[i] == "\n" || text[i] == "\015") begin
          if (token.len() > 0) tokens.push_back(token);
          token = "";
        end else token = {token, string'(text[i])};
      end
      if (token.len() > 0) tokens.push_back(token);
    endfunction

    function bit is_number(string text);
      if (text.len() == 0) return 1'b0;
      for (int i = 0; i < text.len(); i++) begin
        if (!(text[i] inside {["0" : "9"]}) && !(i == 0 && text[i] == "-")) return 1'b0;
      end
      return text != "-";
    endfunction

    function longint number(string text);
      longint value;
      if (!is_number(text)) fail($sformatf("'%s' is not a number", text));
      value = text.atoi();
      if (text.len() > 9) begin
        value = 0;
        for (int i = (text[0] == "-" ? 1 : 0); i < text.len(); i++)
        value = value * 10 + (text[i] - "0");
        if (text[0] == "-") value = -value;
      end
      return value;
    endfunction

    function int register_index(string text);
      int index;
      if (text.len() < 2 || text[0] != "r") fail($sformatf("'%s' is not a register", text));
      index = number(text.substr(1, text.len() - 1));
      if (index < 0 || index >= REGISTERS) fail($sformatf("register '%s' out of range", text));
      return index;
    endfunction

    function int location_index(string text);
      foreach (locations[i]) if (locations[i] == text) return i;
      fail($sformatf("unknown location '%s'", text));
      return -1;
    endfunction

    // Parse "loc" or "loc+offset"
    function void parse_address(string text, ref mh_op_t op);
      int plus;
      plus = -1;
      for (int i = 0; i < text.len(); i++) if (text[i] == "+") plus = i;
      if (plus < 0) begin
        op.location = location_index(text);
        op.offset   = 0;
      end else begin
        op.location = location_index(text.substr(0, plus - 1));
        op.offset   = int'(number(text.substr(plus + 1, text.len() - 1)));
      end
    endfunction

    // Parse an immediate, a register or "register+immediate"
    function void parse_source(string text, ref mh_op_t op);
      int plus;
      op.source = NO_REGISTER;
      op.immediate = '0;
      if (is_number(text)) begin
        op.immediate = XLEN'(number(text));
        return;
      end
      plus = -1;
      for (int i = 0; i < text.len(); i++) if (text[i] == "+") plus = i;
      if (plus < 0) op.source = register_index(text);
      else begin
        op.source = register_index(text.substr(0, plus - 1));
        op.immediate = XLEN'(number(text.substr(plus + 1, text.len() - 1)));
      end
    endfunction

    function logic [FENCE_SET_WIDTH-1:0] fence_set(string text);
      logic [FENCE_SET_WIDTH-1:0] set;
      set = '0;
      for (int i = 0; i < text.len(); i++) begin
        case (text[i])
          "r": set[FENCE_BIT_R] = 1'b1;
          "w": set[FENCE_BIT_W] = 1'b1;
          "i": set[FENCE_BIT_I] = 1'b1;
          "o": set[FENCE_BIT_O] = 1'b1;
          default: fail($sformatf("bad fence set '%s'", text));
        endcase
      end
      return set;
    endfunction

    function mh_op_t blank();
      mh_op_t op;
      op = '{kind: KIND_LOAD, size: SIZE_DOUBLE, amo_op: AMO_SWAP, default: '0};
      op.location = -1;
      op.dest = NO_REGISTER;
      op.source = NO_REGISTER;
      op.address_dependence = NO_REGISTER;
      op.data_dependence = NO_REGISTER;
      op.target = -1;
      op.pipe = -1;
      op.source_line = line_number;
      return op;
    endfunction

    // Split a mnemonic such as "amoadd.w.aq" into its parts
    function void mnemonic(string text, ref string base, ref string width, ref bit aq, ref bit rl);
      string parts[$];
      string part;
      part = "";
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == ".") begin
          parts.push_back(part);
          part = "";
        end else part = {part, string'(text[i])};
      end
      parts.push_back(part);
      base = parts[0];
      width = parts.size() > 1 ? parts[1] : "";
      aq = 1'b0;
      rl = 1'b0;
      for (int i = 2; i < parts.size(); i++) begin
        if (parts[i] == "aq") aq = 1'b1;
        else if (parts[i] == "rl") rl = 1'b1;
        else if (parts[i] == "aqrl") begin
          aq = 1'b1;
          rl = 1'b1;
        end else fail($sformatf("bad suffix in '%s'", text));
      end
    endfunction

    function mem_size_e width_size(string width);
      case (width)
        "w": return SIZE_WORD;
        "d": return SIZE_DOUBLE;
        default: fail($sformatf("atomic width '%s'", width));
      endcase
      return SIZE_DOUBLE;
    endfunction

    // Parse one instruction line into an operation
    function mh_op_t parse_op(int hart, string tokens[$]);
      mh_op_t op;
      string base;
      string width;
      bit aq;
      bit rl;
      int first_option;
      op = blank();
      mnemonic(tokens[0], base, width, aq, rl);
      first_option = tokens.size();
      case (base)
        "ld", "lw", "lwu", "lh", "lhu", "lb", "lbu": begin
          if (tokens.size() < 3) fail("load needs a register and a location");
          op.kind = KIND_LOAD;
          op.size = base[1] == "d" ? SIZE_DOUBLE : (base[1] == "w" ? SIZE_WORD :
              (base[1] == "h" ? SIZE_HALF : SIZE_BYTE));
          op.is_unsigned = base.len() == 3;
          op.dest = register_index(tokens[1]);
          parse_address(tokens[2], op);
          first_option = 3;
        end
        "sd", "sw", "sh", "sb": begin
          if (tokens.size() < 3) fail("store needs a location and a value");
          op.kind = KIND_STORE;
          op.size = base[1] == "d" ? SIZE_DOUBLE : (base[1] == "w" ? SIZE_WORD :
              (base[1] == "h" ? SIZE_HALF : SIZE_BYTE));
          parse_address(tokens[1], op);
          parse_source(tokens[2], op);
          first_option = 3;
        end
        "fence": begin
          op.kind = KIND_FENCE;
          if (width == "tso") begin
            op.tso = 1'b1;
            op.pred = 4'b0011;
            op.succ = 4'b0011;
            first_option = 1;
          end else begin
            if (tokens.size() < 3) fail("fence needs two sets");
            op.pred = fence_set(tokens[1]);
            op.succ = fence_set(tokens[2]);
            first_option = 3;
          end
        end
        "lr": begin
          if (tokens.size() < 3) fail("lr needs a register and a location");
          op.kind = KIND_LR;
          op.size = width_size(width);
          op.aq   = aq;
          op.rl   = rl;
          op.dest = register_index(tokens[1]);
          parse_address(tokens[2], op);
          first_option = 3;
        end
        "sc": begin
          if (tokens.size() < 4) fail("sc needs a register, a location and a value");
          op.kind = KIND_SC;
          op.size = width_size(width);
          op.aq   = aq;
          op.rl   = rl;
          op.dest = register_index(tokens[1]);
          parse_address(tokens[2], op);
          parse_source(tokens[3], op);
          first_option = 4;
        end
        "amoswap", "amoadd", "amoand", "amoor", "amoxor", "amomin", "amomax", "amominu", "amomaxu": begin
          if (tokens.size() < 4) fail("AMO needs a register, a location and a value");
          op.kind = KIND_AMO;
          op.size = width_size(width);
          op.aq   = aq;
          op.rl   = rl;
          case (base)
            "amoswap": op.amo_op = AMO_SWAP;
            "amoadd":  op.amo_op = AMO_ADD;
            "amoand":  op.amo_op = AMO_AND;
            "amoor":   op.amo_op = AMO_OR;
            "amoxor":  op.amo_op = AMO_XOR;
            "amomin":  op.amo_op = AMO_MIN;
            "amomax":  op.amo_op = AMO_MAX;
            "amominu": op.amo_op = AMO_MINU;
            default:   op.amo_op = AMO_MAXU;
          endcase
          op.dest = register_index(tokens[1]);
          parse_address(tokens[2], op);
          parse_source(tokens[3], op);
          first_option = 4;
        end
        "bnez", "beqz": begin
          if (tokens.size() < 3) fail("branch needs a register and a label");
          op.is_branch = 1'b1;
          op.branch_on_zero = base == "beqz";
          op.source = register_index(tokens[1]);
          pending_targets[hart].push_back(programs[hart].size());
          pending_labels[hart].push_back(tokens[2]);
          op.predict_taken = 1'b1;
          first_option = 3;
        end
        default: fail($sformatf("unknown instruction '%s'", tokens[0]));
      endcase

      // Options
      for (int i = first_option; i < tokens.size(); i++) begin
        string key;
        string value;
        int equals;
        equals = -1;
        for (int c = 0; c < tokens[i].len(); c++) if (tokens[i][c] == "=" && equals < 0) equals = c;
        if (equals < 0) begin
          if (tokens[i] == "nottaken" && op.is_branch) op.predict_taken = 1'b0;
          else if (tokens[i] == "taken" && op.is_branch) op.predict_taken = 1'b1;
          else fail($sformatf("bad option '%s'", tokens[i]));
          continue;
        end
        key   = tokens[i].substr(0, equals - 1);
        value = tokens[i].substr(equals + 1, tokens[i].len() - 1);
        case (key)
          "addr":  op.address_dependence = register_index(value);
          "data":  op.data_dependence = register_index(value);
          "pipe":  op.pipe = int'(number(value));
          "delay": op.delay = int'(number(value));
          default: fail($sformatf("bad option '%s'", tokens[i]));
        endcase
      end
      return op;
    endfunction

    // Parse "1:r0", "x" and the "=value" or "=*" of an allow line
    function void parse_observable(string text);
      int colon;
      colon = -1;
      for (int i = 0; i < text.len(); i++) if (text[i] == ":") colon = i;
      observables.push_back(text);
      if (colon < 0) begin
        observe_hart.push_back(-1);
        observe_register.push_back(-1);
        observe_location.push_back(location_index(text));
      end else begin
        observe_hart.push_back(int'(number(text.substr(0, colon - 1))));
        observe_register.push_back(register_index(text.substr(colon + 1, text.len() - 1)));
        observe_location.push_back(-1);
        if (observe_hart[$] < 0 || observe_hart[$] >= harts) fail("observed hart out of range");
      end
    endfunction

    function void parse_allow(string tokens[$]);
      bit seen[int];
      bit any[$];
      logic [XLEN-1:0] values[$];
      foreach (observables[i]) begin
        any.push_back(1'b0);
        values.push_back('0);
      end
      for (int i = 1; i < tokens.size(); i++) begin
        int equals;
        int index;
        string name;
        string value;
        equals = -1;
        for (int c = 0; c < tokens[i].len(); c++) if (tokens[i][c] == "=") equals = c;
        if (equals < 0) fail($sformatf("bad outcome term '%s'", tokens[i]));
        name  = tokens[i].substr(0, equals - 1);
        value = tokens[i].substr(equals + 1, tokens[i].len() - 1);
        index = -1;
        foreach (observables[o]) if (observables[o] == name) index = o;
        if (index < 0) fail($sformatf("'%s' is not observed", name));
        seen[index] = 1'b1;
        if (value == "*") any[index] = 1'b1;
        else values[index] = XLEN'(number(value));
      end
      if (seen.size() != observables.size()) fail("an allowed outcome must name every observable");
      foreach (any[i]) begin
        pattern_any.push_back(any[i]);
        pattern_value.push_back(values[i]);
      end
      patterns++;
    endfunction

    // Read the whole case file
    function void read(string path_in);
      int file;
      string text;
      string tokens[$];
      int hart;
      int repeat_count;
      int repeat_start;
      string repeat_lines[$];
      int repeat_numbers[$];
      bit in_repeat;
      path = path_in;
      file = $fopen(path, "r");
      if (file == 0) $fatal(1, "cannot open litmus file %s", path);
      hart = -1;
      in_repeat = 1'b0;
      line_number = 0;
      while (!$feof(
          file
      )) begin
        text = "";
        if ($fgets(text, file) == 0) break;
        line_number++;
        split(text, tokens);
        if (tokens.size() == 0) continue;

        // Collect a repeated block, then parse it once per copy
        if (in_repeat) begin
          if (tokens[0] != "end") begin
            repeat_lines.push_back(text);
            repeat_numbers.push_back(line_number);
            continue;
          end
          in_repeat = 1'b0;
          for (int copy = 0; copy < repeat_count; copy++) begin
            foreach (repeat_lines[i]) begin
              line_number = repeat_numbers[i];
              split(repeat_lines[i], tokens);
              parse_program_line(hart, tokens, $sformatf("_%0d", copy));
            end
          end
          continue;
        end

        case (tokens[0])
          "litmus": name = tokens[1];
          "harts": begin
            harts = int'(number(tokens[1]));
            if (harts < 1 || harts > MAX_HARTS) fail("hart count out of range");
          end
          "locations":
          for (int i = 1; i < tokens.size(); i++) begin
            locations.push_back(tokens[i]);
            atomic_location.push_back(1'b0);
            initial_values.push_back('0);
          end
          "init": initial_values[location_index(tokens[1])] = XLEN'(number(tokens[2]));
          "iterations": iterations = int'(number(tokens[1]));
          "skew": skew = int'(number(tokens[1]));
          "warm": warm_percent = int'(number(tokens[1]));
          "watchdog": watchdog = int'(number(tokens[1]));
          "snoop_bound": snoop_bound = 1'b1;
          "adjacent": adjacent = 1'b1;
          "latency": begin
            latency_min = int'(number(tokens[1]));
            latency_max = int'(number(tokens[2]));
          end
          "sweep": begin
            sweep_hart = int'(number(tokens[1]));
            sweep_min  = int'(number(tokens[2]));
            sweep_max  = int'(number(tokens[3]));
          end
          "hart": begin
            hart = int'(number(tokens[1]));
            if (hart < 0 || hart >= harts) fail("hart out of range");
          end
          "observe": for (int i = 1; i < tokens.size(); i++) parse_observable(tokens[i]);
          "allow": parse_allow(tokens);
          "repeat": begin
            if (hart < 0) fail("repeat outside a hart");
            repeat_count = int'(number(tokens[1]));
            repeat_lines.delete();
            repeat_numbers.delete();
            in_repeat = 1'b1;
          end
          default: begin
            if (hart < 0) fail($sformatf("'%s' outside a hart", tokens[0]));
            parse_program_line(hart, tokens, "");
          end
        endcase
      end
      $fclose(file);
      if (in_repeat) fail("repeat without end");
      resolve_labels();
      if (harts == 0 || name == "") fail("litmus name or hart count missing");
      if (observables.size() == 0 || patterns == 0) fail("no observables or allowed outcomes");
    endfunction

    function void parse_program_line(int hart, string tokens[$], string suffix);
      string label;
      if (tokens[0][tokens[0].len()-1] == ":") begin
        label = {tokens[0].substr(0, tokens[0].len() - 2), suffix};
        if (labels[hart].exists(label)) fail($sformatf("label '%s' defined twice", label));
        labels[hart][label] = programs[hart].size();
        return;
      end
      programs[hart].push_back(parse_op(hart, tokens));
      if (programs[hart][$].kind inside {KIND_LR, KIND_SC, KIND_AMO} && !programs[hart][$].is_branch)
        atomic_location[programs[hart][$].location] = 1'b1;
      if (programs[hart][$].is_branch && suffix != "")
        pending_labels[hart][$] = {pending_labels[hart][$], suffix};
    endfunction

    function void resolve_labels();
      for (int hart = 0; hart < MAX_HARTS; hart++) begin
        foreach (pending_targets[hart][i]) begin
          if (!labels[hart].exists(pending_labels[hart][i]))
            $fatal(1, "%s: hart %0d: unknown label '%s'", path, hart, pending_labels[hart][i]);
          programs[hart][pending_targets[hart][i]].target = labels[hart][pending_labels[hart][i]];
        end
      end
    endfunction

    // Return 1 when the outcome matches an allowed pattern
    function bit allowed(logic [XLEN-1:0] values[$]);
      for (int p = 0; p < patterns; p++) begin
        bit match;
        match = 1'b1;
        foreach (values[i]) begin
          int slot;
          slot = p * observables.size() + i;
          if (!pattern_any[slot] && pattern_value[slot] != values[i]) match = 1'b0;
        end
        if (match) return 1'b1;
      end
      return 1'b0;
    endfunction

    function string describe(logic [XLEN-1:0] values[$]);
      string text;
      text = "";
      foreach (values[i])
      text = {text, i == 0 ? "" : " ", $sformatf("%s=%0d", observables[i], $signed(values[i]))};
      return text;
    endfunction
  endclass

  // Per-location coherence checker for multi-hart traffic
  // Every store writes a value unique to its location. The coherence order of a location is rebuilt
  // from the L2's serialization: each write of the line into L2 memory from an L1 shows the latest
  // store of that L1's tenure, so the hart's own stores up to that one are placed there.
  class flg_coherence_checker;
    typedef struct {
      int hart;
      int index;
    } store_id_t;

    typedef struct {
      int hart;
      logic [XLEN-1:0] value;
      int own_before;
      longint cycle;
    } load_t;

    typedef struct {
      int hart;
      logic [XLEN-1:0] read_before;
      bit has_read;
    } store_note_t;

    logic [PA_WIDTH-1:0] addresses[$];
    int location_of[logic [PA_WIDTH-1:0]];
    logic [XLEN-1:0] initial_values[$];
    store_id_t writer[int][logic [XLEN-1:0]];
    logic [XLEN-1:0] chain[int][MAX_HARTS][$];
    logic [XLEN-1:0] latest_read[int][MAX_HARTS];
    bit has_read[int][MAX_HARTS];
    logic [XLEN-1:0] read_before_store[int][MAX_HARTS][$];
    bit store_after_read[int][MAX_HARTS][$];
    load_t loads[int][MAX_HARTS][$];
    int errors;
    int error_prints;
    int checked_loads;
    int checked_pairs;
    int reverse_free_pairs;
    int foreign_reads;

    function void error(string text);
      errors++;
      if (error_prints < 20) $display("ERROR coherence: %s", text);
      error_prints++;
    endfunction

    function void add_location(logic [PA_WIDTH-1:0] pa, logic [XLEN-1:0] initial_value);
      location_of[pa] = addresses.size();
      addresses.push_back(pa);
      initial_values.push_back(initial_value);
    endfunction

    function bit tracked(logic [PA_WIDTH-1:0] pa);
      return location_of.exists(pa);
    endfunction

    // Record a committed doubleword store or load, in each hart's program order
    function void note_store(int hart, logic [PA_WIDTH-1:0] pa, logic [XLEN-1:0] value);
      int location;
      store_id_t id;
      location = location_of[pa];
      if (writer.exists(location) && writer[location].exists(value))
        error($sformatf("value %h stored twice to %h", value, pa));
      id.hart = hart;
      id.index = chain[location][hart].size();
      writer[location][value] = id;
      chain[location][hart].push_back(value);
      read_before_store[location][hart].push_back(latest_read[location][hart]);
      store_after_read[location][hart].push_back(has_read[location][hart]);
    endfunction

    function void note_load(int hart, logic [PA_WIDTH-1:0] pa, logic [XLEN-1:0] value,
                            longint cycle);
      int location;
      load_t load;
      location = location_of[pa];
      load.hart = hart;
      load.value = value;
      load.own_before = chain[location][hart].size() - 1;
      load.cycle = cycle;
      loads[location][hart].push_back(load);
      latest_read[location][hart] = value;
      has_read[location][hart] = 1'b1;
    endfunction

    // Rebuild the coherence order of every location, then check every load
    function void check(memory_write_t log[$]);
      int position[int][logic [XLEN-1:0]];
      int placed[int][MAX_HARTS];
      int order_size[int];
      foreach (addresses[location]) begin
        position[location][initial_values[location]] = 0;
        order_size[location] = 1;
        for (int hart = 0; hart < MAX_HARTS; hart++) placed[location][hart] = 0;
      end

      // Place each hart's stores up to the one each L2 write shows
      foreach (log[i]) begin
        foreach (addresses[location]) begin
          logic [XLEN-1:0] value;
          store_id_t id;
          if (line_of(addresses[location]) != {log[i].line, {LINE_OFFSET_WIDTH{1'b0}}}) continue;
          value = log[i].data[64*int'(addresses[location][5:3])+:64];
          if (value == initial_values[location] && !(writer.exists(
                  location
              ) && writer[location].exists(
                  value
              )))
            continue;
          if (!writer.exists(location) || !writer[location].exists(value)) begin
            error(
                $sformatf(
                "L2 received %h for %h, which no committed store wrote", value, addresses[location]
                ));
            continue;
          end
          id = writer[location][value];

          // Another hart's value comes back with the rest of the line, after its writer gave it up
          if (id.hart != log[i].hart) begin
            if (placed[location][id.hart] <= id.index)
              error($sformatf(
                    "hart %0d wrote back %h to %h before hart %0d, which stored it, did",
                    log[i].hart,
                    value,
                    addresses[location],
                    id.hart
                    ));
            continue;
          end
          if (id.index + 1 < placed[location][id.hart]) begin
            error($sformatf(
                  "hart %0d wrote back %h to %h after a later store of its own",
                  id.hart,
                  value,
                  addresses[location]
                  ));
            continue;
          end
          while (placed[location][id.hart] <= id.index) begin
            position[location][chain[location][id.hart][placed[location][id.hart]]] =
                order_size[location]++;
            placed[location][id.hart]++;
          end
        end
      end

      // Check every load against the order
      foreach (addresses[location]) begin
        for (int hart = 0; hart < MAX_HARTS; hart++) begin
          if (placed[location][hart] != chain[location][hart].size())
            error($sformatf(
                  "%0d stores of hart %0d to %h never reached the L2",
                  chain[location][hart].size() - placed[location][hart],
                  hart,
                  addresses[location]
                  ));
        end
        for (int hart = 0; hart < MAX_HARTS; hart++) begin
          int previous;
          load_t previous_load;
          previous = -1;
          foreach (loads[location][hart][i]) begin
            load_t load;
            int seen;
            int own;
            load = loads[location][hart][i];
            checked_loads++;
            if (!position[location].exists(load.value)) begin
              error($sformatf(
                    "hart %0d load of %h in cycle %0d read %h, never written there",
                    hart,
                    addresses[location],
                    load.cycle,
                    load.value
                    ));
              continue;
            end
            seen = position[location][load.value];
            if (writer.exists(
                    location
                ) && writer[location].exists(
                    load.value
                ) && writer[location][load.value].hart != hart)
              foreign_reads++;

            // CoRR: a later load never reads an earlier value
            if (previous >= 0) begin
              checked_pairs++;
              if (seen < previous)
                error($sformatf(
                      "hart %0d load of %h committed in cycle %0d read %h (place %0d in the coherence order), after a load committed in cycle %0d read %h (place %0d)",
                      hart,
                      addresses[location],
                      load.cycle,
                      load.value,
                      seen,
                      previous_load.cycle,
                      previous_load.value,
                      previous
                      ));
            end
            previous = seen;
            previous_load = load;

            // CoWR: never older than the hart's own latest earlier store
            if (load.own_before >= 0) begin
              own = position[location][chain[location][hart][load.own_before]];
              if (seen < own)
                error($sformatf(
                      "hart %0d load of %h in cycle %0d read %h, older than its own earlier store",
                      hart,
                      addresses[location],
                      load.cycle,
                      load.value
                      ));
            end
          end

          // CoRW: a store comes after every value its hart read before it
          foreach (chain[location][hart][i]) begin
            if (!store_after_read[location][hart][i]) continue;
            if (!position[location].exists(read_before_store[location][hart][i])) continue;
            if (!position[location].exists(chain[location][hart][i])) continue;
            if (position[location][chain[location][hart][i]] <
                position[location][read_before_store[location][hart][i]])
              error($sformatf(
                    "hart %0d store of %h to %h is ordered before a value it read earlier",
                    hart,
                    chain[location][hart][i],
                    addresses[location]
                    ));
          end
        end
      end
    endfunction
  endclass

  // Reference model of one hart with the A extension
  class flg_atomic_ref_model extends flg_ref_model;
    bit reservation_valid;
    logic [PA_WIDTH-1:0] reservation_line;

    function new(flg_page_tables tables_in, xlate_ctx_t ctx_in);
      super.new(tables_in, ctx_in);

      // Open memory through the last PMP entry, as the multi-hart core does after every reset
      pmp.write(CSR_PMPADDR0 + 12'd15, 64'h003F_FFFF_FFFF_FFFF);
      pmp.write(CSR_PMPCFG2, 64'h1F00_0000_0000_0000);
    endfunction

    function pma_class_e region_class(logic [PA_WIDTH-1:0] pa);
      for (int i = 0; i < PMA_REGIONS; i++) begin
        if (pa >= PMA_BASE_DEFAULT[i] && pa < PMA_LIMIT_DEFAULT[i])
          return pma_class_e'(PMA_CLASS_DEFAULT[i]);
      end
      return PMA_NONE;
    endfunction

    // Check an atomic: misaligned first, then translation, then the region and the L2 answer.
    // An SC never requests its line, so it gets no error answer and only fails.
    function access_result_t atomic_fault_check(logic [VA_WIDTH-1:0] va, mem_size_e size, bit is_lr,
                                                bit is_sc);
      access_result_t result;
      result = '{default: '0};
      result.tval = va;
      if ((va & VA_WIDTH'(size_of(size) - 1)) != 0) begin
        result.fault = 1'b1;
        result.cause = is_lr ? CAUSE_LOAD_MISALIGNED : CAUSE_STORE_MISALIGNED;
        return result;
      end
      result = check(va, size, !is_lr);
      if (result.fault) return result;
      if (region_class(
              result.pa
          ) != PMA_MEMORY || (!is_sc && result.pa >= ERROR_BASE && result.pa < ERROR_LIMIT)) begin
        result.fault = 1'b1;
        result.cause = is_lr ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
      end
      return result;
    endfunction

    function logic [XLEN-1:0] read_sized(logic [PA_WIDTH-1:0] pa, mem_size_e size);
      logic [XLEN-1:0] raw;
      raw = '0;
      for (int i = 0; i < size_of(size); i++) raw[8*i+:8] = read_byte(pa + PA_WIDTH'(i));
      if (size == SIZE_WORD) raw = {{32{raw[31]}}, raw[31:0]};
      return raw;
    endfunction

    function void write_sized(logic [PA_WIDTH-1:0] pa, mem_size_e size, logic [XLEN-1:0] value);
      for (int i = 0; i < size_of(size); i++) write_byte(pa + PA_WIDTH'(i), value[8*i+:8]);
    endfunction


    // Apply an LR, SC or AMO in program order; the line_lost flag says the line left the L1
    function access_result_t atomic(mh_op_t op, logic [XLEN-1:0] operand, bit line_lost);
      access_result_t result;
      logic [XLEN-1:0] old;
      result = atomic_fault_check(op.va, op.size, op.kind == KIND_LR, op.kind == KIND_SC);
      if (result.fault) return result;
      case (op.kind)
        KIND_LR: begin
          result.value = read_sized(result.pa, op.size);
          reservation_valid = 1'b1;
          reservation_line = line_of(result.pa);
        end
        KIND_SC: begin
          if (reservation_valid && reservation_line == line_of(result.pa) && !line_lost) begin
            write_sized(result.pa, op.size, operand);
            result.value = '0;
          end else result.value = SC_FAIL_CODE;
          reservation_valid = 1'b0;
        end
        default: begin
          old = read_sized(result.pa, op.size);
          write_sized(result.pa, op.size, amo_result(op.amo_op, op.size, old, operand));
          result.value = old;
        end
      endcase
      return result;
    endfunction
  endclass

  // Shared state of one multi-hart run
  class flg_mh_env;
    flg_hart_ctl harts[MAX_HARTS];
    flg_coherence_checker coherence;
    flg_atomic_ref_model reference;
    int errors;
    int error_prints;
    longint cycle;
    bit lost_lines[logic [PA_WIDTH-1:0]];
    bit atomic_lines[logic [PA_WIDTH-1:0]];
    int reference_checks;
    int atomics_checked;
    int corrupt_mode;
    bit corrupted;
    int lines_lost_before_sc;

    function new();
      for (int hart = 0; hart < MAX_HARTS; hart++) harts[hart] = new(hart);
    endfunction

    function void error(string text);
      errors++;
      if (error_prints < 30) $display("[%0d] ERROR %s", cycle, text);
      else if (error_prints == 30) $display("[%0d] ERROR (further errors not printed)", cycle);
      error_prints++;
    endfunction

    // Translate an access of a committed operation for the checkers
    function logic [PA_WIDTH-1:0] physical(logic [VA_WIDTH-1:0] va);
      access_result_t result;
      result = env.reference.check(va, SIZE_BYTE, 1'b0);
      return result.pa;
    endfunction

    // Self-test of the coherence checker: replace one loaded value with a stale or unwritten one
    function logic [XLEN-1:0] corrupt(mh_commit_t item);
      int location;
      location = coherence.location_of[physical(item.op.va)];
      if (corrupt_mode == 0 || corrupted) return item.result;
      if (corrupt_mode == 1 && item.cycle > 200) begin
        corrupted = 1'b1;
        $display("[%0d] coherence self-test: hart %0d load of %h reported as unwritten",
                 item.cycle, item.hart, item.op.va);
        return ~item.result;
      end
      if (corrupt_mode == 2 && coherence.has_read[location][item.hart] &&
          coherence.latest_read[location][item.hart] != coherence.initial_values[location]) begin
        corrupted = 1'b1;
        $display("[%0d] coherence self-test: hart %0d load of %h reported as the initial value",
                 item.cycle, item.hart, item.op.va);
        return coherence.initial_values[location];
      end
      return item.result;
    endfunction

    // Check one committed operation of one hart
    function void commit(mh_commit_t item);
      access_result_t expected;
      if (item.op.is_branch) return;

      // Coherence checker, doublewords of tracked locations only
      if (coherence != null && !item.fault && item.op.size == SIZE_DOUBLE &&
          item.op.kind inside {KIND_LOAD, KIND_STORE, KIND_LR, KIND_SC, KIND_AMO} &&
          coherence.tracked(
              physical(item.op.va)
          )) begin
        case (item.op.kind)
          KIND_LOAD, KIND_LR:
          coherence.note_load(item.hart, physical(item.op.va), corrupt(item), item.cycle);
          KIND_STORE: coherence.note_store(item.hart, physical(item.op.va), item.store_value);
          KIND_SC:
          if (item.result == '0)
            coherence.note_store(item.hart, physical(item.op.va), item.store_value);
          default: begin
            coherence.note_load(item.hart, physical(item.op.va), item.result, item.cycle);
            coherence.note_store(item.hart, physical(item.op.va), item.store_value);
          end
        endcase
      end

      // Reference model of a single hart
      if (reference == null || item.hart != 0) return;
      reference_checks++;
      case (item.op.kind)
        KIND_LOAD: begin
          prog_op_t load;
          load = '{kind: KIND_LOAD, size: item.op.size, default: '0};
          load.is_unsigned = item.op.is_unsigned;
          load.va = item.op.va;
          expected = reference.load(load);
        end
        KIND_STORE: begin
          prog_op_t store;
          store = '{kind: KIND_STORE, size: item.op.size, default: '0};
          store.va = item.op.va;
          store.data = item.store_value;
          expected = item.fault ? reference.check(item.op.va, item.op.size, 1'b1) :
              reference.store(store);
        end
        KIND_LR, KIND_SC, KIND_AMO: begin
          logic [PA_WIDTH-1:0] line;
          bit lost;
          line = line_of(physical(item.op.va));
          if (item.op.kind == KIND_LR && !item.fault) lost_lines.delete(line);
          lost = item.op.kind == KIND_SC && lost_lines.exists(line);
          if (lost) lines_lost_before_sc++;
          expected = reference.atomic(item.op, item.store_value, lost);
          if (item.op.kind == KIND_SC) lost_lines.delete(line);
          atomics_checked++;
        end
        default: begin
          if (item.fault) error($sformatf("hart %0d fence reported an exception", item.hart));
          return;
        end
      endcase
      if (expected.fault != item.fault) begin
        error($sformatf(
              "hart %0d %s %s va %h (line %0d) %s, expected %s",
              item.hart,
              item.op.kind.name(),
              item.op.size.name(),
              item.op.va,
              item.op.source_line,
              item.fault ? $sformatf(
                  "faulted with cause %0d", item.cause
              ) : "did not fault",
              expected.fault ? $sformatf(
                  "cause %0d", expected.cause
              ) : "no fault"
              ));
      end else if (expected.fault) begin
        if (expected.cause != item.cause || expected.tval != item.tval)
          error($sformatf(
                "hart %0d %s va %h cause %0d tval %h, expected cause %0d tval %h",
                item.hart,
                item.op.kind.name(),
                item.op.va,
                item.cause,
                item.tval,
                expected.cause,
                expected.tval
                ));
      end else if (item.op.kind != KIND_STORE && expected.value != item.result) begin
        error($sformatf(
              "hart %0d %s %s %s va %h (line %0d) returned %h, expected %h",
              item.hart,
              item.op.kind.name(),
              item.op.kind == KIND_AMO ? item.op.amo_op.name() : "",
              item.op.size.name(),
              item.op.va,
              item.op.source_line,
              item.result,
              expected.value
              ));
      end
    endfunction
  endclass

  flg_mh_env mh;

endpackage
