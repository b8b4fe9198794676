// ============================================================================
// nb_tb_trace.svh : program trace reader and trace run
// ============================================================================

// ----------------------------------------------------------------------------
// One memory op of a trace, with the value the log gave it
// ----------------------------------------------------------------------------
class nb_tb_trace_op extends nb_tb_op;
  bit [63:0] expected;
  bit [63:0] written;
endclass

// ----------------------------------------------------------------------------
// Trace file: initial image and memory ops in program order
// ----------------------------------------------------------------------------
class nb_tb_trace;

  localparam int MEM_FIELDS = 16;
  localparam int OP_FIELDS  = 12;

  string          name;
  string          path;
  byte unsigned   image[bit [63:0]];
  nb_tb_trace_op  ops[$];
  int             end_count;

  static function bit [2:0] kind_of(string text, output bit known);
    known = 1'b1;
    case (text)
      "LOAD":      return `NB_OP_LOAD;
      "STORE":     return `NB_OP_STORE;
      "LR":        return `NB_OP_LR;
      "SC":        return `NB_OP_SC;
      "AMO":       return `NB_OP_AMO;
      "FENCE":     return `NB_OP_FENCE;
      "FENCE_TSO": return `NB_OP_FENCE_TSO;
      default: begin
        known = 1'b0;
        return `NB_OP_LOAD;
      end
    endcase
  endfunction

  static function bit [1:0] size_of(int bytes, output bit known);
    known = 1'b1;
    case (bytes)
      1:       return `NB_SZ_BYTE;
      2:       return `NB_SZ_HALF;
      4:       return `NB_SZ_WORD;
      8:       return `NB_SZ_DOUBLE;
      default: begin
        known = 1'b0;
        return `NB_SZ_BYTE;
      end
    endcase
  endfunction

  // Every line must parse, or the run fails
  function bit read(string file_path, output string problem);
    int        fd;
    int        count;
    int        line_number;
    string     text;
    string     word;
    bit [63:0] address;
    int        bytes[MEM_FIELDS];
    int        index;
    string     kind_text;
    bit [63:0] vaddr;
    int        size_bytes;
    bit [63:0] value;
    int        is_signed;
    bit [63:0] func;
    int        aq;
    int        rl;
    bit [63:0] data;
    bit [63:0] written;
    bit [63:0] pc;
    bit        known_kind;
    bit        known_size;
    nb_tb_trace_op op;

    path      = file_path;
    problem   = "";
    end_count = -1;
    fd = $fopen(file_path, "r");
    if (fd == 0) begin
      problem = $sformatf("cannot open trace %s", file_path);
      return 1'b0;
    end

    line_number = 0;
    while ($fgets(text, fd) > 0) begin
      line_number++;
      if (text.len() > 0 && text[text.len()-1] == "\n") text = text.substr(0, text.len() - 2);
      if (text.len() == 0) continue;
      if ($sscanf(text, "%s", word) != 1) begin
        problem = $sformatf("%s line %0d: no record", file_path, line_number);
        break;
      end

      if (word == "PROG") begin
        if ($sscanf(text, "PROG %s", name) != 1) problem = "PROG line without a name";
      end else if (word == "MEM") begin
        count = $sscanf(text, "MEM %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", address,
                        bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5], bytes[6],
                        bytes[7], bytes[8], bytes[9], bytes[10], bytes[11], bytes[12],
                        bytes[13], bytes[14], bytes[15]);
        if (count < 2) problem = "MEM line without bytes";
        for (int i = 0; i < count - 1; i++) image[address + 64'(i)] = bytes[i];
      end else if (word == "END") begin
        if ($sscanf(text, "END %d", end_count) != 1) problem = "END line without a count";
      end else begin
        count = $sscanf(text, "%d %s %h %d %h %d %h %d %d %h %h %h", index, kind_text, vaddr,
                        size_bytes, value, is_signed, func, aq, rl, data, written, pc);
        if (count != OP_FIELDS) problem = $sformatf("%0d of %0d op fields", count, OP_FIELDS);
        else if (index != ops.size())
          problem = $sformatf("op %0d where op %0d was due", index, ops.size());
        else if (end_count >= 0) problem = "op after END";
        else begin
          op           = new();
          op.index     = index;
          op.kind      = kind_of(kind_text, known_kind);
          op.size      = size_of(size_bytes, known_size);
          op.is_signed = is_signed[0];
          op.func      = func[7:0];
          op.aq        = aq[0];
          op.rl        = rl[0];
          op.data      = data;
          op.pc        = pc;
          op.expected  = value;
          op.written   = written;

          // Random immediate, so that the AGU adds as well
          op.offset    = 64'($urandom_range(4095)) - 64'd2048;
          op.base      = vaddr - op.offset;
          if (!known_kind) problem = $sformatf("unknown kind %s", kind_text);
          else if (!known_size && !op.is_fence()) problem = $sformatf("size %0d", size_bytes);
          ops.push_back(op);
        end
      end
      if (problem != "") begin
        problem = $sformatf("%s line %0d: %s", file_path, line_number, problem);
        break;
      end
    end
    $fclose(fd);

    if (problem == "" && end_count < 0) problem = $sformatf("%s has no END line", file_path);
    if (problem == "" && end_count != ops.size())
      problem = $sformatf("%s: END gives %0d ops, the trace holds %0d", file_path, end_count,
                          ops.size());
    if (problem == "" && ops.size() == 0) problem = $sformatf("%s holds no op", file_path);
    return problem == "";
  endfunction

  // Memory after the whole program, as the log tells it
  function void final_image(ref byte unsigned result[bit [63:0]]);
    result = image;
    foreach (ops[i]) begin
      nb_tb_trace_op op;
      op = ops[i];
      if (op.kind == `NB_OP_STORE || (op.kind == `NB_OP_SC && op.expected == 0) ||
          op.kind == `NB_OP_AMO)
        for (int b = 0; b < op.bytes(); b++) result[op.vaddr() + 64'(b)] = op.written[8*b+:8];
    end
  endfunction

endclass

// ----------------------------------------------------------------------------
// Trace run: the program's ops in random issue order, results against the log
// ----------------------------------------------------------------------------
class nb_tb_prog_run extends nb_tb_directed;

  localparam int REPLAY_LIMIT_PER_MILLE = 50;

  nb_tb_trace trace;
  longint     scheduled_for[int];
  int         commits_of[int];
  int         log_checks;
  bit         rate_target;

  function new(virtual nb_lsu_if vif, bit rate_target);
    super.new(vif);
    this.rate_target = rate_target;
    trace            = new();
  endfunction

  virtual function bit choose_knobs();
    return cfg.pick("prog");
  endfunction

  function void map_page(bit [51:0] vpn);
    if (gen.pagemap.pages.exists(vpn)) return;
    gen.pagemap.map(vpn, gen.fresh_ppn(), 1'b0, `NB_TLB_OK);
    tlb.present[vpn] = 1'b1;
  endfunction

  virtual function void build_program();
    string             file_path;
    string             problem;
    bit [`NB_PA_W-1:0] paddr;
    bit                warm_line[bit [57:0]];

    if (!$value$plusargs("PROG=%s", file_path)) $fatal(1, "+TEST=prog needs +PROG=<trace>");
    if (!trace.read(file_path, problem)) $fatal(1, "trace: %s", problem);

    // Pages of the image and of both ends of every op
    foreach (trace.image[a]) map_page(a[63:12]);
    foreach (trace.ops[i]) begin
      map_page(trace.ops[i].vaddr() >> 12);
      map_page((trace.ops[i].vaddr() + 64'(trace.ops[i].bytes() - 1)) >> 12);
    end

    // Initial image in both memories, some lines resident
    foreach (trace.image[a]) begin
      paddr = golden.paddr_of(a);
      l1d.mem.write(paddr, trace.image[a]);
      golden.mem.write(paddr, trace.image[a]);
      if (!warm_line.exists(a[63:6])) begin
        warm_line[a[63:6]] = 1'b1;
        if ($urandom_range(99) < cfg.l1_warm_pct) l1d.warm(paddr);
      end
    end

    foreach (trace.ops[i]) begin
      gen.expect_fault(trace.ops[i]);
      if (trace.ops[i].fault) $fatal(1, "trace: %s faults in the page map", trace.ops[i].describe());
      program_ops.push_back(trace.ops[i]);
    end
    $display("trace: %s, %0d ops, %0d image bytes, %0d pages", trace.name, trace.ops.size(),
             trace.image.num(), gen.pagemap.pages.num());
  endfunction

  // Each fetched instance draws its own issue times
  virtual function void every_cycle();
    nb_tb_inst inst;
    if (!traffic) return;
    foreach (rob.window[i]) begin
      inst = rob.window[i];
      if (inst.wrong_path) continue;
      if (scheduled_for.exists(inst.op.index) && scheduled_for[inst.op.index] == inst.alloc_cycle)
        continue;
      scheduled_for[inst.op.index] = inst.alloc_cycle;
      release_addr(inst.op.index, inst.alloc_cycle + 1 + $urandom_range(cfg.issue_delay_max));
      release_data(inst.op.index, inst.alloc_cycle + 1 + $urandom_range(cfg.issue_delay_max));
    end
  endfunction

  virtual function void committed(nb_tb_inst inst);
    nb_tb_trace_op op;
    bit [63:0]     seen;

    if (inst.wrong_path || !$cast(op, inst.op)) return;
    if (!commits_of.exists(op.index)) commits_of[op.index] = 0;
    commits_of[op.index]++;
    if (op.kind inside {`NB_OP_STORE, `NB_OP_FENCE, `NB_OP_FENCE_TSO}) return;

    seen = committed_value[op.index];
    if (op.kind != `NB_OP_LOAD) seen = inst.late_value;
    log_checks++;
    if (seen != op.expected)
      nb_tb_fail($sformatf("trace %s: %s committed %h, the log gives %h%s", trace.name,
                           op.describe(), seen, op.expected,
                           nb_tb_pick(op.kind == `NB_OP_SC, ", later values no longer follow the log",
                                      "")));
  endfunction

  virtual task final_check();
    byte unsigned      expected_image[bit [63:0]];
    int                missing;
    int                differ;
    longint unsigned   loads;
    longint unsigned   replays;

    missing = 0;

    foreach (trace.ops[i])
      if (!commits_of.exists(i) || commits_of[i] != 1) begin
        if (missing < 4)
          $display("trace: %s committed %0d times", trace.ops[i].describe(),
                   commits_of.exists(i) ? commits_of[i] : 0);
        missing++;
      end
    if (missing > 0) nb_tb_fail($sformatf("trace %s: %0d ops not committed exactly once",
                                          trace.name, missing));

    trace.final_image(expected_image);
    differ = 0;
    foreach (expected_image[a])
      if (l1d.mem.read(golden.paddr_of(a)) != expected_image[a]) begin
        if (differ < 4)
          $display("trace: byte at %h is %h, the log leaves %h", a,
                   l1d.mem.read(golden.paddr_of(a)), expected_image[a]);
        differ++;
      end
    if (differ > 0)
      nb_tb_fail($sformatf("trace %s: %0d bytes of the final memory differ from the log",
                           trace.name, differ));

    read_counters();
    loads   = counter_value[`NB_CNT_LD_COMMIT];
    replays = counter_value[`NB_CNT_REPLAY];
    $display("trace: %s checked %0d load, LR, SC and AMO results against the log", trace.name,
             log_checks);
    if (loads == 0) begin
      nb_tb_fail($sformatf("trace %s: no committed load counted", trace.name));
      return;
    end
    $display("prog %s: %0d replays in %0d committed loads, %0d.%0d per thousand (target at most %0d)",
             trace.name, replays, loads, replays * 1000 / loads, (replays * 10000 / loads) % 10,
             REPLAY_LIMIT_PER_MILLE);
    if (rate_target && replays * 1000 > loads * REPLAY_LIMIT_PER_MILLE)
      nb_tb_fail($sformatf("prog %s: %0d.%0d replays per thousand committed loads, above %0d",
                           trace.name, replays * 1000 / loads, (replays * 10000 / loads) % 10,
                           REPLAY_LIMIT_PER_MILLE));
  endtask

endclass
