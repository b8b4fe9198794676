// ============================================================================
// nb_tb_trace.svh : program trace reader and trace run
// ============================================================================

// ----------------------------------------------------------------------------
// One memory op of a trace, with the value the log gave it
// ----------------------------------------------------------------------------
class nb_tb_trace_op extends nb_tb_op;
  bit [63:0] expected;
  bit [63:0] written;
  int        addr_dep;
  int        data_dep;
  int        between;
endclass

// ----------------------------------------------------------------------------
// Trace file: initial image and memory ops in program order
// ----------------------------------------------------------------------------
class nb_tb_trace;

  localparam int MEM_FIELDS = 16;
  localparam int OP_FIELDS  = 15;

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
    int        addr_dep;
    int        data_dep;
    int        between;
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
        count = $sscanf(text, "%d %s %h %d %h %d %h %d %d %h %h %h %d %d %d", index, kind_text,
                        vaddr, size_bytes, value, is_signed, func, aq, rl, data, written, pc,
                        addr_dep, data_dep, between);
        if (count != OP_FIELDS) problem = $sformatf("%0d of %0d op fields", count, OP_FIELDS);
        else if (index != ops.size())
          problem = $sformatf("op %0d where op %0d was due", index, ops.size());
        else if (end_count >= 0) problem = "op after END";
        else if (addr_dep >= index || data_dep >= index || addr_dep < -1 || data_dep < -1)
          problem = $sformatf("operand sources %0d and %0d are no older ops", addr_dep, data_dep);
        else if (between < 0) problem = $sformatf("%0d instructions before the op", between);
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
          op.addr_dep  = addr_dep;
          op.data_dep  = data_dep;
          op.between   = between;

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
  localparam int REGION_OPS             = 64;
  localparam int REGION_DELAY_MAX       = 4;
  localparam int TOP_STORES             = 4;

  nb_tb_trace trace;
  string      placement;
  int         place_seed;
  bit [51:0]  data_pages[$];
  bit         fold_drawn;
  bit [`NB_TB_GRAN_SET_W-1:0] page_fold;
  bit [`NB_TB_GRAN_SET_W-1:0] odd_page_change;
  longint     scheduled_for[int];
  int         commits_of[int];
  int         log_checks;
  bit         rate_target;
  bit         age_ordered;

  // Operand readiness of the age-ordered model, per op index
  int         addr_jitter_max;
  int         data_jitter_max;
  int         region_delay[int];
  int         addr_delay[int];
  int         data_delay[int];
  longint     addr_free_at[int];
  longint     data_free_at[int];

  // Loads that issued ahead of an older store address, and why
  int         loads_issued;
  int         ahead_operand;
  int         ahead_port;
  int         ahead_translation;
  bit         sta_request_valid;
  bit [63:0]  sta_request_vaddr;
  bit         sta_translating[int];
  int         ahead_of_pc[bit [63:0]];
  int         sta_busy_cycles;
  int         sta_ready_waiting;

  function new(virtual nb_lsu_if vif, bit rate_target);
    super.new(vif);
    this.rate_target = rate_target;
    age_ordered      = rate_target;
    trace            = new();
  endfunction

  // The age-ordered model never holds back a ready op, so its ports idle only when the LSU
  // is not ready or nothing is ready
  virtual function bit choose_knobs();
    int value;
    if (!cfg.pick("prog")) return 0;

    // The replay-rate target is measured with the address check on
    if (rate_target) begin
      cfg.achk        = 1'b1;
      cfg.achk_toggle = 0;
    end
    if (age_ordered) cfg.tlb_miss_pct = 0;
    if ($value$plusargs("TLB_MISS=%d", value)) cfg.tlb_miss_pct = value;
    pick_placement();
    if (age_ordered) begin
      cfg.issue_idle_pct = 0;
      addr_jitter_max    = $urandom_range(3, 1);
      data_jitter_max    = addr_jitter_max + $urandom_range(4);
      $display("cfg: age-ordered issue, region delay 0 to %0d per %0d ops, jitter address 0 to %0d data 0 to %0d",
               REGION_DELAY_MAX, REGION_OPS, addr_jitter_max, data_jitter_max);
      $display("cfg: frontend %0d instructions per cycle, DTLB misses on the first touch of a page",
               nb_tb_rob::FRONTEND_WIDTH);
    end else
      $display("cfg: random issue, delay 0 to %0d, ports idle %0d%%", cfg.issue_delay_max,
               cfg.issue_idle_pct);
    return 1;
  endfunction

  // ------------------------------------------------------------------------
  // Placement of the data pages
  // ------------------------------------------------------------------------
  function void pick_placement();
    int bit_index;
    placement       = "drawn";
    place_seed      = 0;
    odd_page_change = '0;
    void'($value$plusargs("PLACE=%s", placement));
    void'($value$plusargs("PLACE_SEED=%d", place_seed));
    if (placement.len() > 8 && placement.substr(0, 7) == "fold_bit") begin
      bit_index = placement.substr(8, placement.len() - 1).atoi();
      if (bit_index < 0 || bit_index >= `NB_TB_GRAN_SET_W ||
          placement != $sformatf("fold_bit%0d", bit_index))
        $fatal(1, "+PLACE=%s names no bit of the %0d-bit fold", placement, `NB_TB_GRAN_SET_W);
      odd_page_change[bit_index] = 1'b1;
    end else if (!(placement inside {"drawn", "fold_eq"})) $fatal(1, "unknown +PLACE=%s", placement);
  endfunction

  function bit [`NB_TB_GRAN_SET_W-1:0] fold_of_page(bit [51:0] vpn);
    return vpn[0] ? page_fold ^ odd_page_change : page_fold;
  endfunction

  // A page seed other than 0 gives each page its own salt, so the pages move apart
  function bit [`NB_PA_W-13:0] page_salt(bit [51:0] vpn);
    bit [63:0] hash;
    if (place_seed == 0) return '0;
    hash = ({12'h0, vpn} + 64'(place_seed) * 64'hD6E8_FEB8_6659_FD93) * 64'h9E37_79B9_7F4A_7C15;
    return hash[63:64-(`NB_PA_W-12)];
  endfunction

  // Under a fold rule the first page is drawn freely and sets the fold, and each later page is
  // drawn as usual and then moved to its fold, so the run keeps every other draw. The rate runs
  // start with an empty DTLB, so every page misses once.
  function void map_page(bit [51:0] vpn);
    bit [`NB_PA_W-13:0] ppn;
    if (gen.pagemap.pages.exists(vpn)) return;
    if (placement == "drawn" || !fold_drawn) begin
      ppn        = gen.fresh_ppn(page_salt(vpn));
      page_fold  = nb_tb_pagemap::fold(ppn) ^ (vpn[0] ? odd_page_change : '0);
      fold_drawn = 1'b1;
    end else ppn = gen.fresh_ppn_folded(fold_of_page(vpn), page_salt(vpn));
    gen.pagemap.map(vpn, ppn, 1'b0, `NB_TLB_OK);
    data_pages.push_back(vpn);
    if (!age_ordered) tlb.present[vpn] = 1'b1;
  endfunction

  function void report_placement();
    bit [51:0] vpns[$];
    string     line;
    vpns = data_pages;
    vpns.sort();
    line = "";
    foreach (vpns[i])
      line = {line, $sformatf(" %0h:%0h:%0h", vpns[i], gen.pagemap.pages[vpns[i]].ppn,
                              nb_tb_pagemap::fold(gen.pagemap.pages[vpns[i]].ppn))};
    $display("place: %s, page seed %0d, page, physical page and its %0d-bit set-index fold:%s",
             placement, place_seed, `NB_TB_GRAN_SET_W, line);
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

    // Instruction number of every op, for the frontend of the rate runs
    if (age_ordered) begin
      longint number;
      number = 0;
      foreach (trace.ops[i]) begin
        number += trace.ops[i].between;
        rob.inst_number[i] = number;
        number++;
      end
      rob.frontend_on = 1'b1;
      $display("trace: %0d instructions, %0d of them memory ops", number, trace.ops.size());
    end
    $display("trace: %s, %0d ops, %0d image bytes, %0d pages", trace.name, trace.ops.size(),
             trace.image.num(), gen.pagemap.pages.num());
    report_placement();
  endfunction

  // ------------------------------------------------------------------------
  // Random issue: each fetched instance draws its own issue times
  // ------------------------------------------------------------------------
  function void schedule_random();
    nb_tb_inst inst;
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

  // ------------------------------------------------------------------------
  // Age-ordered issue
  // ------------------------------------------------------------------------
  // A source op has written back, committed, or does not exist
  function bit source_ready(int index);
    bit [63:0] value;
    if (index < 0) return 1'b1;
    return value_of(index, value);
  endfunction

  function int delay_of_region(int index);
    int region;
    region = index / REGION_OPS;
    if (!region_delay.exists(region)) region_delay[region] = $urandom_range(REGION_DELAY_MAX);
    return region_delay[region];
  endfunction

  // Operands of a fetched instance become ready a drawn delay after allocation or after the
  // writeback of the load they come from, whichever is later
  function void track_operands(nb_tb_inst inst);
    nb_tb_trace_op op;
    int            index;
    if (!$cast(op, inst.op)) return;
    index = op.index;
    if (!scheduled_for.exists(index) || scheduled_for[index] != inst.alloc_cycle) begin
      scheduled_for[index] = inst.alloc_cycle;
      addr_delay[index]    = delay_of_region(index) + $urandom_range(addr_jitter_max);
      data_delay[index]    = delay_of_region(index) + $urandom_range(data_jitter_max);
      addr_free_at[index]  = FAR;
      data_free_at[index]  = FAR;
    end
    if (addr_free_at[index] == FAR && source_ready(op.addr_dep))
      addr_free_at[index] = cycle + 1 + addr_delay[index];
    if (data_free_at[index] == FAR && source_ready(op.data_dep))
      data_free_at[index] = cycle + 1 + data_delay[index];
  endfunction

  function bit held(nb_tb_inst inst);
    return inst == rob.port_hold[0] || inst == rob.port_hold[1] || inst == rob.port_hold[2] ||
           inst == rob.port_hold[3];
  endfunction

  // Each port takes the oldest ops whose operands are ready in the next cycle. Only those are
  // released to the ROB model, so its own choice among them is free.
  function void schedule_oldest_ready();
    nb_tb_inst inst;
    int        index;
    int        load_slots;
    int        sta_slots;
    int        std_slots;
    longint    next;

    next       = cycle + 1;
    load_slots = int'(rob.port_hold[0] == null) + int'(rob.port_hold[1] == null);
    sta_slots  = int'(rob.port_hold[2] == null);
    std_slots  = int'(rob.port_hold[3] == null);
    if (rob.port_hold[2] != null) sta_busy_cycles++;

    foreach (rob.window[i]) begin
      inst = rob.window[i];
      if (inst.wrong_path) continue;
      track_operands(inst);
      index = inst.op.index;
      release_addr(index, FAR);
      release_data(index, FAR);
      if (!addr_free_at.exists(index)) continue;

      if (held(inst)) begin
        release_op(index, next);
        continue;
      end
      if (!inst.addr_issued && addr_free_at[index] <= next) begin
        if (inst.op.uses_load_port() && load_slots > 0) begin
          release_addr(index, next);
          load_slots--;
        end else if (inst.op.uses_store_port() && sta_slots > 0) begin
          release_addr(index, next);
          sta_slots--;
        end else if (inst.op.uses_store_port()) sta_ready_waiting++;
      end
      if (inst.op.uses_store_port() && !inst.data_issued && data_free_at[index] <= next &&
          std_slots > 0) begin
        release_data(index, next);
        std_slots--;
      end
    end
  endfunction

  // ------------------------------------------------------------------------
  // Loads issued ahead of an older store address
  // ------------------------------------------------------------------------
  // A store that issues in the cycle of a younger load is seen resolved, so only stores
  // still waiting count
  function longint ready_cycle(nb_tb_inst inst);
    if (age_ordered) return addr_free_at.exists(inst.op.index) ? addr_free_at[inst.op.index] : FAR;
    return inst.addr_at;
  endfunction

  // A store address whose DTLB request missed stays unresolved until a retry hits
  function void follow_store_translation();
    nb_tb_inst inst;
    bit [63:0] second;
    if (sta_request_valid)
      foreach (rob.window[i]) begin
        inst = rob.window[i];
        if (!inst.op.uses_store_port() || !inst.addr_issued) continue;
        second = (inst.op.vaddr() | 64'd63) + 64'd1;
        if (inst.op.vaddr() != sta_request_vaddr &&
            !(inst.op.crosses_line() && second == sta_request_vaddr)) continue;
        if (vif.m_tlb2_resp_hit) sta_translating.delete(inst.op.index);
        else sta_translating[inst.op.index] = 1'b1;
      end
    sta_request_valid = vif.m_tlb2_req_valid;
    sta_request_vaddr = vif.m_tlb2_req_vaddr;
  endfunction

  function void classify_issues();
    nb_tb_inst inst;
    nb_tb_inst older;
    bit        operand_late;
    bit        port_wait;
    bit        translating;
    bit [63:0] store_pc;

    foreach (rob.window[i]) begin
      inst = rob.window[i];
      if (inst.wrong_path || !inst.op.is_load() || !inst.addr_issued) continue;
      if (!issued_at.exists(inst.op.index) || issued_at[inst.op.index] != cycle) continue;
      loads_issued++;
      operand_late = 1'b0;
      port_wait    = 1'b0;
      translating  = 1'b0;
      for (int j = 0; j < i; j++) begin
        older = rob.window[j];
        if (older.wrong_path || !older.op.uses_store_port()) continue;
        if (older.addr_issued) begin
          if (sta_translating.exists(older.op.index)) translating = 1'b1;
          continue;
        end
        if (!operand_late && !port_wait) store_pc = older.op.pc;
        if (ready_cycle(older) > cycle) operand_late = 1'b1;
        else port_wait = 1'b1;
      end
      if (operand_late) ahead_operand++;
      else if (port_wait) ahead_port++;
      else if (translating) ahead_translation++;
      if (operand_late || port_wait) begin
        if (!ahead_of_pc.exists(store_pc)) ahead_of_pc[store_pc] = 0;
        ahead_of_pc[store_pc]++;
      end
    end
  endfunction

  virtual function void every_cycle();
    if (!traffic) return;
    follow_store_translation();
    classify_issues();
    if (age_ordered) schedule_oldest_ready();
    else schedule_random();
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

  function void report_issue_order();
    bit [63:0] pcs[$];
    int        counts[$];
    int        best;
    string     line;

    $display("issue: %s order, %0d load issues, %0d ahead of an older store address (%0d with its address operand not ready, %0d waiting for the store-address port)",
             nb_tb_pick(age_ordered, "age-ordered", "random"), loads_issued,
             ahead_operand + ahead_port, ahead_operand, ahead_port);
    $display("issue: %0d more load issues behind an older store address still in a DTLB miss",
             ahead_translation);
    if (age_ordered)
      $display("issue: store-address port held by the LSU in %0d cycles, ready stores waited %0d op-cycles",
               sta_busy_cycles, sta_ready_waiting);

    // Oldest unissued store address of those loads, by pc
    foreach (ahead_of_pc[pc]) begin
      pcs.push_back(pc);
      counts.push_back(ahead_of_pc[pc]);
    end
    line = "";
    for (int n = 0; n < TOP_STORES && pcs.size() > 0; n++) begin
      best = 0;
      foreach (counts[k]) if (counts[k] > counts[best]) best = k;
      line = {line, $sformatf(" pc %0h (%0d)", pcs[best], counts[best])};
      pcs.delete(best);
      counts.delete(best);
    end
    if (line != "") $display("issue: stores passed most often:%s", line);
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
    report_issue_order();
    $display("prog %s: %0d replays in %0d committed loads, %0d.%0d per thousand (target at most %0d)",
             trace.name, replays, loads, replays * 1000 / loads, (replays * 10000 / loads) % 10,
             REPLAY_LIMIT_PER_MILLE);
    // A placement sweep judges the rates itself, so that only other faults fail its runs
    if (rate_target && !$test$plusargs("RATE_REPORT") &&
        replays * 1000 > loads * REPLAY_LIMIT_PER_MILLE)
      nb_tb_fail($sformatf("prog %s: %0d.%0d replays per thousand committed loads, above %0d",
                           trace.name, replays * 1000 / loads, (replays * 10000 / loads) % 10,
                           REPLAY_LIMIT_PER_MILLE));
  endtask

endclass
