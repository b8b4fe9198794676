// ============================================================================
// nb_tb_directed_mp.svh : two-hart directed tests of the review cases
// ============================================================================

typedef class nb_tb_mp_directed;
typedef class nb_tb_mp_dr03;
typedef class nb_tb_mp_dr05;
typedef class nb_tb_mp_dr06;
typedef class nb_tb_mp_sr2;
typedef class nb_tb_mp_cross_inv;
typedef class nb_tb_mp_compare_inv;
typedef class nb_tb_mp_write_restore;
typedef class nb_tb_mp_pred_flush;

// ----------------------------------------------------------------------------
// Scoreboard that also keeps every committed value and its cycle
// ----------------------------------------------------------------------------
class nb_tb_mp_sink extends nb_tb_board;

  nb_tb_mp_directed owner;
  bit [63:0]        value_of[int][int];
  longint           committed_at[int][int];
  int               agent_stores;

  function new(nb_tb_pagemap pagemap, nb_tb_mem mem);
    super.new(pagemap, mem);
  endfunction

  virtual function void commit(int hart, nb_tb_inst inst);
    super.commit(hart, inst);
    value_of[hart][inst.op.index] = (inst.has_late || inst.op.kind != `NB_OP_LOAD) ?
                                    inst.late_value : inst.value;
    committed_at[hart][inst.op.index] = owner.cycle;
  endfunction

  // A store of a thread without an LSU, in the graph as a hart of its own
  function void agent_store(int hart, bit [`NB_PA_W-1:0] paddr, int bytes, bit [63:0] value);
    void'(graph.store(hart, paddr, bytes, value));
    for (int i = 0; i < bytes; i++) touched[paddr + i] = 1'b1;
    agent_stores++;
  endfunction

  function bit done(int hart, int index);
    return committed_at.exists(hart) && committed_at[hart].exists(index);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Two harts with hand-written programs, released in rounds
// ----------------------------------------------------------------------------
class nb_tb_mp_directed extends nb_tb_system;

  localparam longint FAR         = 64'sh3FFF_FFFF_FFFF_FFFF;
  localparam int     AGENT       = 2;
  localparam int     AREA_PAGES  = 4;
  localparam longint ROUND_LIMIT = 5000;

  nb_tb_mp_sink      sink;
  nb_tb_op           code[HARTS][$];
  longint            addr_at_of[HARTS][int];
  longint            data_at_of[HARTS][int];
  int                squashes_of[HARTS][int];
  bit [63:0]         area;
  int                area_lines;
  int                round_index;

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
    area_lines = AREA_PAGES * 64;
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  static function bit owns(string test);
    return test inside {"dr03_fence_tso", "dr05_tso_mp", "dr06_sc_timeout", "sr2_spin",
                        "cross_inv", "compare_inv_flush", "write_restore", "pred_flushed"};
  endfunction

  static task start(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1, string test);
    nb_tb_mp_directed directed;
    case (test)
      "dr03_fence_tso":    begin nb_tb_mp_dr03 t = new(vif0, vif1); directed = t; end
      "dr05_tso_mp":       begin nb_tb_mp_dr05 t = new(vif0, vif1); directed = t; end
      "dr06_sc_timeout":   begin nb_tb_mp_dr06 t = new(vif0, vif1); directed = t; end
      "sr2_spin":          begin nb_tb_mp_sr2 t = new(vif0, vif1); directed = t; end
      "cross_inv":         begin nb_tb_mp_cross_inv t = new(vif0, vif1); directed = t; end
      "compare_inv_flush": begin nb_tb_mp_compare_inv t = new(vif0, vif1); directed = t; end
      "write_restore":     begin nb_tb_mp_write_restore t = new(vif0, vif1); directed = t; end
      default:             begin nb_tb_mp_pred_flush t = new(vif0, vif1); directed = t; end
    endcase
    directed.run(test);
  endtask

  // --------------------------------------------------------------------------
  // Hooks
  // --------------------------------------------------------------------------
  // Quiet knobs, each test widens them
  virtual function bit choose_knobs(nb_tb_cfg cfg, int hart);
    return cfg.randomize() with {
      num_ops == 0;
      io_pct == 0;
      fault_pct == 0;
      alloc_idle_pct == 0;
      issue_delay_max inside {[0 : 4]};
      issue_idle_pct == 0;
      commit_idle_pct inside {[0 : 10]};
      flush_per_mille == 0;
      gap_max == 0;
      wrong_path_pct == 0;
      l1_retry_pct == 0;
      l1_mshrs == 16;
      l1_fill_delay_max inside {[4 : 30]};
      l1_inv_per_mille == 0;
      l1_uncached_miss_pct == 0;
      tlb_miss_pct == 0;
      filter == `NB_FILTER_NUS_NRS;
    };
  endfunction

  virtual function void build_program();
  endfunction

  virtual task body();
  endtask

  virtual function void every_cycle();
  endfunction

  virtual function void final_check();
  endfunction

  // --------------------------------------------------------------------------
  // Program building
  // --------------------------------------------------------------------------
  // A line that no earlier op used, resident in no L1D, its page in every DTLB
  function bit [63:0] fresh_line();
    if (area_lines == AREA_PAGES * 64) begin
      area       = fresh_pages(AREA_PAGES, 1'b0);
      area_lines = 0;
      for (int p = 0; p < AREA_PAGES; p++)
        for (int h = 0; h < HARTS; h++) harts[h].tlb.present[area[63:12] + p] = 1'b1;
    end
    area_lines++;
    return area + 64'(64 * (area_lines - 1));
  endfunction

  function void place(int hart, bit [63:0] vaddr, bit resident, bit writable);
    bit [`NB_LINE_W-1:0] line;
    line = line_of(vaddr);
    harts[hart].l1d.resident.delete(line);
    harts[hart].l1d.writable.delete(line);
    if (resident) harts[hart].l1d.resident[line] = 1'b1;
    if (writable) harts[hart].l1d.writable[line] = 1'b1;
  endfunction

  // Every stored byte gets a value no other store to it writes
  function bit [63:0] unique_value(bit [63:0] vaddr, int bytes);
    bit [`NB_PA_W-1:0] address[$];
    bit [63:0]         value;
    for (int i = 0; i < bytes; i++) address.push_back(board.paddr_of(vaddr + i));
    if (!values.take(address, value)) $fatal(1, "testbench: no fresh value left at %h", vaddr);
    return value;
  endfunction

  function int add(int hart, bit [2:0] kind, bit [63:0] vaddr, bit [1:0] size = `NB_SZ_DOUBLE,
                   bit [63:0] pc = 0);
    nb_tb_op op;
    op           = new();
    op.index     = code[hart].size();
    op.kind      = kind;
    op.size      = size;
    op.is_signed = 1'b0;
    op.shared    = 1'b1;
    op.func      = '0;
    op.offset    = 64'($urandom_range(2047));
    op.base      = vaddr - op.offset;
    op.pc        = (pc != 0) ? pc : 64'h8000_0000 + 64'(hart) * 64'h10_0000 + 64'(4 * op.index);
    op.fault     = 1'b0;
    op.io        = 1'b0;
    if (op.uses_store_port()) op.data = unique_value(vaddr, op.bytes());
    code[hart].push_back(op);
    return op.index;
  endfunction

  function int add_fence(int hart, bit [3:0] pred, bit [3:0] succ);
    int index;
    index = add(hart, `NB_OP_FENCE, '0);
    code[hart][index].func = {pred, succ};
    return index;
  endfunction

  function int add_fence_tso(int hart);
    int index;
    index = add(hart, `NB_OP_FENCE_TSO, '0);
    code[hart][index].func = 8'h33;
    return index;
  endfunction

  // --------------------------------------------------------------------------
  // Rounds: ops up to an index go to each ROB from a start cycle
  // --------------------------------------------------------------------------
  task play(int upto[HARTS], int skew[HARTS]);
    longint started;
    int     queued[HARTS];
    started = cycle;
    for (int h = 0; h < HARTS; h++) queued[h] = harts[h].rob.ops.size();
    forever begin
      for (int h = 0; h < HARTS; h++)
        if (queued[h] < upto[h] && cycle >= started + skew[h]) begin
          while (queued[h] < upto[h]) begin
            harts[h].rob.ops.push_back(code[h][queued[h]]);
            queued[h]++;
          end
          harts[h].rob.last_commit = cycle;
        end
      if (queued[0] == upto[0] && queued[1] == upto[1] && all_finished()) break;
      if (cycle - started > ROUND_LIMIT) begin
        nb_tb_summary();
        $fatal(1, "watchdog: round %0d did not finish in %0d cycles, oldest of hart 0 %s, hart 1 %s",
               round_index, ROUND_LIMIT,
               harts[0].rob.window.size() > 0 ? harts[0].rob.state_of(harts[0].rob.window[0]) : "none",
               harts[1].rob.window.size() > 0 ? harts[1].rob.state_of(harts[1].rob.window[0]) : "none");
      end
      @(posedge vifs[0].clk);
    end
    round_index++;
  endtask

  // A coherent store of a thread without an LSU, refused while a copy cannot go this cycle
  function bit agent_write(bit [63:0] vaddr, bit [63:0] value, int bytes = 8);
    bit [`NB_PA_W-1:0] paddr;
    paddr = paddr_of(vaddr);
    if (!coherence.agent_store(paddr, bytes, value)) return 1'b0;
    sink.agent_store(AGENT, paddr, bytes, value);
    return 1'b1;
  endfunction

  function void release_op(int hart, int index, longint at);
    addr_at_of[hart][index] = at;
    data_at_of[hart][index] = at;
  endfunction

  function nb_tb_inst live(int hart, int index);
    foreach (harts[hart].rob.window[i])
      if (harts[hart].rob.window[i].op.index == index) return harts[hart].rob.window[i];
    return null;
  endfunction

  function bit [`NB_PA_W-1:0] paddr_of(bit [63:0] vaddr);
    return board.paddr_of(vaddr);
  endfunction

  // Memory value of a doubleword before any store of the run
  function bit [63:0] initial_value(bit [63:0] vaddr, int bytes = 8);
    bit [63:0] value;
    value = '0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = nb_tb_mem::initial_byte(paddr_of(vaddr + i));
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Per-cycle monitor, after the models have sampled the cycle
  // --------------------------------------------------------------------------
  task monitor();
    nb_tb_inst inst;
    forever begin
      @(negedge vifs[0].clk);
      #1;
      if (vifs[0].rst) continue;
      for (int h = 0; h < HARTS; h++) begin
        if (vifs[h].m_squash_valid) begin
          inst = harts[h].rob.find(vifs[h].m_squash_tag);
          if (inst != null) begin
            if (!squashes_of[h].exists(inst.op.index)) squashes_of[h][inst.op.index] = 0;
            squashes_of[h][inst.op.index]++;
          end
        end
        foreach (harts[h].rob.window[i]) begin
          int index;
          inst  = harts[h].rob.window[i];
          index = inst.op.index;
          if (addr_at_of[h].exists(index)) inst.addr_at = addr_at_of[h][index];
          if (data_at_of[h].exists(index)) inst.data_at = data_at_of[h][index];
        end
      end
      every_cycle();
    end
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  task run(string name);
    nb_tb_cfg cfg[HARTS];

    test = name;
    for (int h = 0; h < HARTS; h++) begin
      cfg[h]           = new();
      cfg[h].test_name = test;
      if (!choose_knobs(cfg[h], h)) $fatal(1, "testbench: knobs of %s are unsatisfiable", test);
    end
    for (int h = 0; h < HARTS; h++) begin
      cfg[h].mode = cfg[0].mode;
      cfg[h].override();
      harts[h]     = new(vifs[h]);
      harts[h].cfg = cfg[h];
      $display("cfg: hart %0d", h);
      cfg[h].print();
    end
    mode   = cfg[0].mode;
    filter = cfg[0].filter;

    sink       = new(pagemap, coherence.mem);
    sink.owner = this;
    build_harts(sink);
    for (int h = 0; h < HARTS; h++) harts[h].rob.ops.delete();
    build_program();

    fork
      clock_models();
      monitor();
    join_none
    reset_for(4 + $urandom_range(4));
    fork
      harts[0].configure(1'b0);
      harts[1].configure(1'b0);
    join
    for (int h = 0; h < HARTS; h++) begin
      harts[h].apb.write(nb_tb_apb::REG_CNT_CTRL, nb_tb_apb::CNT_CLEAR);
      harts[h].rob.last_commit = cycle;
    end
    traffic = 1'b1;

    body();
    wait_quiet();
    traffic = 1'b0;
    if (!board.check(mode, test)) nb_tb_fail("the committed history of all threads has a cycle");
    for (int h = 0; h < HARTS; h++) harts[h].l1d.final_check();
    final_check();
    report();

    if (nb_tb_errors > 0) begin
      nb_tb_summary();
      $fatal(1, "FAIL %s with %0d errors", test, nb_tb_errors);
    end
    $display("PASS %s", test);
    $finish;
  endtask

endclass

// ----------------------------------------------------------------------------
// DR-03: sd A; fence.tso; sd F behind a store buffer of missing lines
// ----------------------------------------------------------------------------
// Hart 0 fills its store buffer with stores to missing lines, then stores A
// (missing) and, behind a FENCE.TSO, F (resident and writable). Hart 1 polls F
// then A across a read fence while A waits for its fill.
class nb_tb_mp_dr03 extends nb_tb_mp_directed;

  localparam int ROUNDS  = 24;
  localparam int FILLERS = 6;
  localparam int POLLS   = 6;
  localparam int SPREAD  = 60;

  int        store_a[ROUNDS];
  int        poll_f[ROUNDS][POLLS];
  int        poll_a[ROUNDS][POLLS];
  int        upto[ROUNDS][HARTS];
  bit [63:0] value_a[ROUNDS];
  bit [63:0] value_f[ROUNDS];
  bit [63:0] old_a[ROUNDS];
  bit [63:0] old_f[ROUNDS];
  bit [63:0] vaddr_f[ROUNDS];
  bit        opened[ROUNDS];
  bit        seen_f[ROUNDS];
  int        outcomes[2][2];

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
  endfunction

  virtual function bit choose_knobs(nb_tb_cfg cfg, int hart);
    if (!super.choose_knobs(cfg, hart)) return 1'b0;
    if (hart == 0) cfg.l1_fill_delay_max = 60;
    return 1'b1;
  endfunction

  virtual function void build_program();
    bit [63:0] a;
    bit [63:0] f;
    int        index;
    for (int r = 0; r < ROUNDS; r++) begin
      for (int s = 0; s < FILLERS; s++) void'(add(0, `NB_OP_STORE, fresh_line() + 64'(8 * s)));
      a = fresh_line() + 64'(8 * $urandom_range(7));
      f = fresh_line() + 64'(8 * $urandom_range(7));
      vaddr_f[r] = f;
      place(0, f, 1'b1, 1'b1);
      place(1, a, 1'b1, 1'b0);
      place(1, f, 1'b1, 1'b0);
      old_a[r]   = initial_value(a);
      old_f[r]   = initial_value(f);
      store_a[r] = add(0, `NB_OP_STORE, a);
      value_a[r] = code[0][store_a[r]].data;
      void'(add_fence_tso(0));
      index      = add(0, `NB_OP_STORE, f);
      value_f[r] = code[0][index].data;
      for (int p = 0; p < POLLS; p++) begin
        poll_f[r][p] = add(1, `NB_OP_LOAD, f);
        void'(add_fence(1, 4'b0010, 4'b0010));
        poll_a[r][p] = add(1, `NB_OP_LOAD, a);
      end
      upto[r][0] = code[0].size();
      upto[r][1] = code[1].size();
      for (int i = (r == 0) ? 0 : upto[r-1][1]; i < upto[r][1]; i++) release_op(1, i, FAR);
    end
  endfunction

  // Hart 1 polls once hart 0 has committed its store of A, and again once the
  // new F is in memory
  virtual function void every_cycle();
    for (int r = 0; r < ROUNDS; r++) begin
      if (!opened[r] && sink.done(0, store_a[r])) begin
        opened[r] = 1'b1;
        for (int p = 0; p < POLLS / 2; p++) begin
          release_op(1, poll_f[r][p], cycle + 1 + $urandom_range(SPREAD));
          release_op(1, poll_a[r][p], cycle + 1 + $urandom_range(SPREAD));
        end
      end
      if (!seen_f[r] && coherence.mem.read(paddr_of(vaddr_f[r])) == value_f[r][7:0]) begin
        seen_f[r] = 1'b1;
        for (int p = POLLS / 2; p < POLLS; p++) begin
          release_op(1, poll_f[r][p], cycle + 1 + $urandom_range(SPREAD / 4));
          release_op(1, poll_a[r][p], cycle + 1 + $urandom_range(SPREAD / 4));
        end
      end
    end
  endfunction

  virtual task body();
    int skew[HARTS];
    skew = '{0, 0};
    for (int r = 0; r < ROUNDS; r++) play(upto[r], skew);
  endtask

  virtual function void final_check();
    bit [63:0] seen_f;
    bit [63:0] seen_a;
    bit        new_f;
    bit        new_a;
    for (int r = 0; r < ROUNDS; r++)
      for (int p = 0; p < POLLS; p++) begin
        seen_f = sink.value_of[1][poll_f[r][p]];
        seen_a = sink.value_of[1][poll_a[r][p]];
        new_f  = seen_f == value_f[r];
        new_a  = seen_a == value_a[r];
        if (!new_f && seen_f != old_f[r])
          nb_tb_fail($sformatf("round %0d: hart 1 read F = %h, neither %h nor %h", r, seen_f,
                               old_f[r], value_f[r]));
        if (!new_a && seen_a != old_a[r])
          nb_tb_fail($sformatf("round %0d: hart 1 read A = %h, neither %h nor %h", r, seen_a,
                               old_a[r], value_a[r]));
        if (new_f && !new_a)
          nb_tb_fail($sformatf("round %0d poll %0d: hart 1 saw the new F and the old A", r, p));
        outcomes[new_f][new_a]++;
      end
    $display("polls: F old A old %0d, F old A new %0d, F new A new %0d, F new A old %0d",
             outcomes[0][0], outcomes[0][1], outcomes[1][1], outcomes[1][0]);
    if (outcomes[1][1] == 0) nb_tb_fail("no poll saw the new F");
    if (outcomes[0][0] == 0) nb_tb_fail("no poll came before the stores");
  endfunction

endclass

// ----------------------------------------------------------------------------
// DR-05: message passing with invalidation and fill timing drawn per round
// ----------------------------------------------------------------------------
// Hart 0 stores B then A. Hart 1 loads A then B, with A often missing so that
// the load of B runs first. RVWMO rounds add a write fence and a read fence.
class nb_tb_mp_dr05 extends nb_tb_mp_directed;

  localparam int ROUNDS    = 300;
  localparam int SKEW_MAX  = 24;

  int        load_a[ROUNDS];
  int        load_b[ROUNDS];
  bit [63:0] value_a[ROUNDS];
  bit [63:0] value_b[ROUNDS];
  bit [63:0] old_a[ROUNDS];
  bit [63:0] old_b[ROUNDS];
  bit [63:0] vaddr_a[ROUNDS];
  bit [63:0] vaddr_b[ROUNDS];
  int        upto[ROUNDS][HARTS];
  int        outcomes[2][2];
  int        squashed;

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
  endfunction

  virtual function void build_program();
    bit fenced;
    int index;
    fenced = mode == `NB_MODE_RVWMO;
    for (int r = 0; r < ROUNDS; r++) begin
      vaddr_a[r] = fresh_line() + 64'(8 * $urandom_range(7));
      vaddr_b[r] = fresh_line() + 64'(8 * $urandom_range(7));
      old_a[r]   = initial_value(vaddr_a[r]);
      old_b[r]   = initial_value(vaddr_b[r]);
      index      = add(0, `NB_OP_STORE, vaddr_b[r]);
      value_b[r] = code[0][index].data;
      if (fenced) void'(add_fence(0, 4'b0001, 4'b0001));
      index      = add(0, `NB_OP_STORE, vaddr_a[r]);
      value_a[r] = code[0][index].data;
      load_a[r]  = add(1, `NB_OP_LOAD, vaddr_a[r]);
      if (fenced) void'(add_fence(1, 4'b0010, 4'b0010));
      load_b[r]  = add(1, `NB_OP_LOAD, vaddr_b[r]);
      upto[r][0] = code[0].size();
      upto[r][1] = code[1].size();
    end
  endfunction

  // Residency and timing are drawn for every round
  virtual task body();
    int skew[HARTS];
    for (int r = 0; r < ROUNDS; r++) begin
      place(1, vaddr_a[r], $urandom_range(9) < 3, 1'b0);
      place(1, vaddr_b[r], $urandom_range(9) < 8, 1'b0);
      place(0, vaddr_a[r], $urandom_range(1), 1'b1);
      place(0, vaddr_b[r], $urandom_range(1), 1'b1);
      for (int h = 0; h < HARTS; h++) begin
        harts[h].cfg.l1_fill_delay_max = $urandom_range(40, 2);
        harts[h].cfg.l1_inv_per_mille  = $urandom_range(1) ? $urandom_range(100) : 0;
        harts[h].cfg.issue_delay_max   = $urandom_range(6);
        skew[h]                        = $urandom_range(SKEW_MAX);
      end
      play(upto[r], skew);
    end
  endtask

  virtual function void final_check();
    bit [63:0] seen_a;
    bit [63:0] seen_b;
    bit        new_a;
    bit        new_b;
    for (int r = 0; r < ROUNDS; r++) begin
      seen_a = sink.value_of[1][load_a[r]];
      seen_b = sink.value_of[1][load_b[r]];
      new_a  = seen_a == value_a[r];
      new_b  = seen_b == value_b[r];
      if ((!new_a && seen_a != old_a[r]) || (!new_b && seen_b != old_b[r]))
        nb_tb_fail($sformatf("round %0d: hart 1 read A = %h and B = %h, values no store wrote", r,
                             seen_a, seen_b));
      if (new_a && !new_b)
        nb_tb_fail($sformatf("round %0d: hart 1 read the new A and the old B", r));
      outcomes[new_a][new_b]++;
      if (squashes_of[1].exists(load_b[r])) squashed++;
    end
    $display("outcomes: A old B old %0d, A old B new %0d, A new B new %0d, A new B old %0d",
             outcomes[0][0], outcomes[0][1], outcomes[1][1], outcomes[1][0]);
    $display("loads of B squashed by their replay: %0d", squashed);
    if (outcomes[1][1] == 0 || outcomes[0][0] == 0)
      nb_tb_fail("the rounds never produced both ordered outcomes");
  endfunction

endclass

// ----------------------------------------------------------------------------
// DR-06: SC long after the lock timed out, the other hart storing meanwhile
// ----------------------------------------------------------------------------
class nb_tb_mp_dr06 extends nb_tb_mp_directed;

  localparam int ROUNDS   = 24;
  localparam int STEP     = 4;
  localparam int SC_DELAY = 100;

  int                  load_reserved[ROUNDS];
  int                  store_conditional[ROUNDS];
  int                  remote[ROUNDS];
  bit [63:0]           target[ROUNDS];
  bit [`NB_LINE_W-1:0] line[ROUNDS];
  int                  upto[ROUNDS][HARTS];
  longint              granted_at;
  int                  current;

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
  endfunction

  virtual function void build_program();
    for (int r = 0; r < ROUNDS; r++) begin
      target[r] = fresh_line() + 64'(8 * $urandom_range(7));
      line[r]   = line_of(target[r]);
      place(0, target[r], 1'b1, 1'b1);
      place(1, target[r], 1'b1, 1'b0);
      load_reserved[r]     = add(0, `NB_OP_LR, target[r]);
      store_conditional[r] = add(0, `NB_OP_SC, target[r]);
      remote[r]            = add(1, `NB_OP_STORE, target[r]);
      release_op(0, store_conditional[r], FAR);
      release_op(1, remote[r], FAR);
      upto[r][0] = code[0].size();
      upto[r][1] = code[1].size();
    end
  endfunction

  // The remote store comes a swept time after the lock, the SC well after the timeout
  virtual function void every_cycle();
    int r;
    r = current;
    if (r >= ROUNDS) return;
    if (granted_at < 0 && harts[0].l1d.holds_lock(line[r])) begin
      granted_at = cycle;
      release_op(1, remote[r], cycle + 1 + r * STEP);
    end
    if (data_at_of[0][store_conditional[r]] == FAR && sink.done(0, load_reserved[r]))
      release_op(0, store_conditional[r], cycle + SC_DELAY);
  endfunction

  virtual task body();
    int skew[HARTS];
    skew = '{0, 0};
    for (int r = 0; r < ROUNDS; r++) begin
      current    = r;
      granted_at = -1;
      play(upto[r], skew);
    end
    current = ROUNDS;
  endtask

  virtual function void final_check();
    int failed;
    failed = 0;
    for (int r = 0; r < ROUNDS; r++) begin
      if (sink.value_of[0][load_reserved[r]] != initial_value(target[r]))
        nb_tb_fail($sformatf("round %0d: LR returned %h, expected %h", r,
                             sink.value_of[0][load_reserved[r]], initial_value(target[r])));
      if (sink.value_of[0][store_conditional[r]] != 64'd1)
        nb_tb_fail($sformatf("round %0d: SC %0d cycles after its lock timed out returned %0d, expected 1",
                             r, SC_DELAY, sink.value_of[0][store_conditional[r]]));
      else failed++;
      if (coherence.mem.read(paddr_of(target[r])) != code[1][remote[r]].data[7:0])
        nb_tb_fail($sformatf("round %0d: memory does not hold the remote store", r));
    end
    $display("SC after the lock timeout: %0d of %0d failed as required", failed, ROUNDS);
  endfunction

endclass

// ----------------------------------------------------------------------------
// SR-2: both harts spin on LR/SC, AMO and stores to one line
// ----------------------------------------------------------------------------
class nb_tb_mp_sr2 extends nb_tb_mp_directed;

  localparam int PAIRS      = 40;
  localparam int SPIN_EVERY = 5;
  localparam int SPINS      = 3;

  int        conditionals[HARTS][$];
  int        stores_of_hart1[$];
  int        successes[HARTS];

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
  endfunction

  virtual function void build_program();
    bit [63:0] target;
    int        index;
    target = fresh_line() + 64'(8 * $urandom_range(7));
    for (int h = 0; h < HARTS; h++) place(h, target, 1'b1, h == 0);
    for (int p = 0; p < PAIRS; p++)
      for (int h = 0; h < HARTS; h++) begin
        if (h == 0 && p % SPIN_EVERY == 0)
          for (int s = 0; s < SPINS; s++) void'(add(h, `NB_OP_LR, target));
        if (h == 1 && p % 4 == 1) stores_of_hart1.push_back(add(h, `NB_OP_STORE, target));
        if (h == 1 && p % 6 == 3) begin
          index = add(h, `NB_OP_AMO, target);
          code[h][index].func = `NB_AMO_SWAP;
        end
        void'(add(h, `NB_OP_LR, target));
        conditionals[h].push_back(add(h, `NB_OP_SC, target));
      end
  endfunction

  virtual task body();
    int upto[HARTS];
    int skew[HARTS];
    upto = '{code[0].size(), code[1].size()};
    skew = '{0, $urandom_range(8)};
    play(upto, skew);
  endtask

  // An SC right behind its LR is checked inside the lock, so none may fail
  virtual function void final_check();
    for (int h = 0; h < HARTS; h++) begin
      foreach (conditionals[h][i])
        if (sink.value_of[h][conditionals[h][i]] == 0) successes[h]++;
      $display("hart %0d: %0d of %0d SC succeeded", h, successes[h], conditionals[h].size());
      if (successes[h] != conditionals[h].size())
        nb_tb_fail($sformatf("hart %0d: %0d SC failed right behind their LR", h,
                             conditionals[h].size() - successes[h]));
    end
    foreach (stores_of_hart1[i])
      if (!sink.done(1, stores_of_hart1[i])) nb_tb_fail("a store of hart 1 never committed");
  endfunction

endclass

// ----------------------------------------------------------------------------
// Line-crossing load whose second line is written between its halves
// ----------------------------------------------------------------------------
// The store of the other thread is swept from two cycles before the load's
// planned issue to nine after it, with and without an older missing load that
// makes the crossing load reordered. Hart 1 reads the second line meanwhile.
class nb_tb_mp_cross_inv extends nb_tb_mp_directed;

  localparam int OFFSETS      = 12;
  localparam int FIRST_OFFSET = -2;
  localparam int VARIANTS     = 2;
  localparam int REPEATS      = 2;
  localparam int ROUNDS       = OFFSETS * VARIANTS * REPEATS;
  localparam int ISSUE_AT     = 4;

  int        crossing[ROUNDS];
  int        older[ROUNDS];
  int        first_bytes[ROUNDS];
  bit [63:0] second_line[ROUNDS];
  bit [63:0] old_value[ROUNDS];
  bit [63:0] new_value[ROUNDS];
  int        upto[ROUNDS][HARTS];

  int        current;
  longint    round_start;
  longint    issued_at[ROUNDS];
  longint    stored_at[ROUNDS];
  int        second_new;
  int        second_old;
  int        squashed;

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
    current = ROUNDS;
  endfunction

  function int offset_of(int r);
    return FIRST_OFFSET + r % OFFSETS;
  endfunction

  virtual function void build_program();
    bit [63:0] first;
    bit [63:0] second;
    bit [63:0] start;
    for (int r = 0; r < ROUNDS; r++) begin
      do begin
        first  = fresh_line();
        second = fresh_line();
      end while (second != first + 64);
      first_bytes[r] = 1 + r % 7;
      second_line[r] = second;
      start          = second - 64'(first_bytes[r]);
      place(0, first, 1'b1, 1'b0);
      place(0, second, 1'b1, 1'b0);
      place(1, second, 1'b1, 1'b0);
      old_value[r] = initial_value(start);
      new_value[r] = unique_value(second, 8);
      older[r]     = -1;
      if ((r / OFFSETS) % VARIANTS == 1) older[r] = add(0, `NB_OP_LOAD, fresh_line());
      crossing[r] = add(0, `NB_OP_LOAD, start);
      void'(add(1, `NB_OP_LOAD, second));
      void'(add(1, `NB_OP_LOAD, second));
      upto[r][0] = code[0].size();
      upto[r][1] = code[1].size();
      release_op(0, crossing[r], FAR);
      stored_at[r] = -1;
      issued_at[r] = -1;
    end
  endfunction

  virtual function void every_cycle();
    nb_tb_inst inst;
    int        r;
    r = current;
    if (r >= ROUNDS) return;
    if (cycle == round_start + 1) release_op(0, crossing[r], round_start + ISSUE_AT);
    inst = live(0, crossing[r]);
    if (issued_at[r] < 0 && inst != null && inst.addr_issued) issued_at[r] = cycle;
    if (stored_at[r] < 0 && cycle >= round_start + ISSUE_AT + offset_of(r) &&
        agent_write(second_line[r], new_value[r]))
      stored_at[r] = cycle;
  endfunction

  virtual task body();
    int skew[HARTS];
    for (int r = 0; r < ROUNDS; r++) begin
      skew        = '{0, $urandom_range(6)};
      current     = r;
      round_start = cycle;
      play(upto[r], skew);
      while (stored_at[r] < 0) @(posedge vifs[0].clk);
    end
    current = ROUNDS;
  endtask

  // The first line's bytes are never written, the second line's come from one store
  virtual function void final_check();
    bit [63:0] seen;
    bit [63:0] expected_new;
    int        low;
    for (int r = 0; r < ROUNDS; r++) begin
      low          = 8 * first_bytes[r];
      seen         = sink.value_of[0][crossing[r]];
      expected_new = old_value[r];
      for (int i = first_bytes[r]; i < 8; i++)
        expected_new[8*i+:8] = new_value[r][8*(i-first_bytes[r])+:8];
      if (seen == old_value[r]) second_old++;
      else if (seen == expected_new) second_new++;
      else
        nb_tb_fail($sformatf("round %0d: crossing load returned %h, expected %h or %h", r, seen,
                             old_value[r], expected_new));
      if (stored_at[r] >= 0 && issued_at[r] >= 0 && stored_at[r] < issued_at[r] &&
          seen != expected_new)
        nb_tb_fail($sformatf("round %0d: store in cycle %0d, load issued in %0d, old value returned",
                             r, stored_at[r], issued_at[r]));
      if (squashes_of[0].exists(crossing[r])) squashed++;
    end
    $display("crossing loads: second line old %0d, new %0d, squashed %0d of %0d", second_old,
             second_new, squashed, ROUNDS);
    if (second_old == 0 || second_new == 0)
      nb_tb_fail("the sweep never put the store on both sides of the load");
  endfunction

endclass

// ----------------------------------------------------------------------------
// Invalidation while the load is in the compare stage, younger flush in flight
// ----------------------------------------------------------------------------
// Under replay-all every load is compared. The other thread writes the load's
// line from its replay request to five cycles later, and a flush of the next
// younger op is sent one to four cycles after the replay request.
class nb_tb_mp_compare_inv extends nb_tb_mp_directed;

  localparam int STORE_OFFSETS = 6;
  localparam int FLUSH_OFFSETS = 4;
  localparam int REPEATS       = 2;
  localparam int ROUNDS        = STORE_OFFSETS * FLUSH_OFFSETS * REPEATS;
  localparam int YOUNGER       = 5;

  int                target[ROUNDS];
  int                next_younger[ROUNDS];
  bit [63:0]         vaddr[ROUNDS];
  bit [63:0]         old_value[ROUNDS];
  bit [63:0]         new_value[ROUNDS];
  int                upto[ROUNDS][HARTS];

  int                current;
  longint            replay_at[ROUNDS];
  bit                stored[ROUNDS];
  bit                flushed[ROUNDS];
  bit                answered[ROUNDS];
  bit [63:0]         replay_data[ROUNDS];
  longint            requests[$];
  int                flushes;
  int                new_seen;

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
    current = ROUNDS;
  endfunction

  virtual function bit choose_knobs(nb_tb_cfg cfg, int hart);
    if (!super.choose_knobs(cfg, hart)) return 1'b0;
    if (hart == 0) cfg.filter = `NB_FILTER_ALL;
    return 1'b1;
  endfunction

  virtual function void build_program();
    bit [63:0] other;
    for (int r = 0; r < ROUNDS; r++) begin
      vaddr[r] = fresh_line() + 64'(8 * $urandom_range(7));
      place(0, vaddr[r], 1'b1, 1'b0);
      place(1, vaddr[r], 1'b1, 1'b0);
      old_value[r] = initial_value(vaddr[r]);
      new_value[r] = unique_value(vaddr[r], 8);
      target[r]    = add(0, `NB_OP_LOAD, vaddr[r]);
      for (int y = 0; y < YOUNGER; y++) begin
        other = fresh_line() + 64'(8 * y);
        place(0, other, 1'b1, 1'b1);
        if (y == 0) next_younger[r] = add(0, (y % 2) ? `NB_OP_STORE : `NB_OP_LOAD, other);
        else void'(add(0, (y % 2) ? `NB_OP_STORE : `NB_OP_LOAD, other));
      end
      void'(add(1, `NB_OP_LOAD, vaddr[r]));
      upto[r][0] = code[0].size();
      upto[r][1] = code[1].size();
      replay_at[r] = -1;
    end
  endfunction

  function int store_offset(int r);
    return r % STORE_OFFSETS;
  endfunction

  function int flush_offset(int r);
    return 1 + (r / STORE_OFFSETS) % FLUSH_OFFSETS;
  endfunction

  virtual function void every_cycle();
    nb_tb_inst younger;
    int        r;
    bit [`NB_PA_W-1:0] paddr;
    r = current;
    if (r >= ROUNDS) return;
    paddr = paddr_of(vaddr[r]);

    // Answers to the target's replay reads, two cycles after each request
    if (requests.size() > 0 && requests[0] + 2 == cycle) begin
      void'(requests.pop_front());
      if (vifs[0].m_l1rp_resp_valid && vifs[0].m_l1rp_resp_code == `NB_RESP_HIT) begin
        answered[r]    = 1'b1;
        replay_data[r] = vifs[0].m_l1rp_resp_data[63:0];
      end
    end
    if (vifs[0].m_l1rp_req_valid && vifs[0].m_l1rp_req_kind == `NB_RKIND_REPLAY &&
        vifs[0].m_l1rp_req_addr[`NB_PA_W-1:3] == paddr[`NB_PA_W-1:3]) begin
      requests.push_back(cycle);
      if (replay_at[r] < 0) replay_at[r] = cycle;
    end
    if (replay_at[r] < 0) return;

    if (!stored[r] && cycle >= replay_at[r] + store_offset(r))
      stored[r] = agent_write(vaddr[r], new_value[r]);
    if (!flushed[r] && cycle == replay_at[r] + flush_offset(r) - 1) begin
      flushed[r] = 1'b1;
      younger    = live(0, next_younger[r]);
      if (younger != null) begin
        harts[0].rob.forced_flush     = 1'b1;
        harts[0].rob.forced_flush_tag = younger.tag;
        flushes++;
      end
    end
  endfunction

  virtual task body();
    int skew[HARTS];
    for (int r = 0; r < ROUNDS; r++) begin
      skew    = '{0, $urandom_range(10)};
      current = r;
      requests.delete();
      play(upto[r], skew);
      while (!stored[r]) @(posedge vifs[0].clk);
    end
    current = ROUNDS;
  endtask

  // The load commits what its last replay read returned
  virtual function void final_check();
    bit [63:0] seen;
    for (int r = 0; r < ROUNDS; r++) begin
      seen = sink.value_of[0][target[r]];
      if (!answered[r]) nb_tb_fail($sformatf("round %0d: the load was never replayed", r));
      else if (seen != replay_data[r])
        nb_tb_fail($sformatf("round %0d: load committed %h, its replay read returned %h", r, seen,
                             replay_data[r]));
      if (seen != old_value[r] && seen != new_value[r])
        nb_tb_fail($sformatf("round %0d: load committed %h, neither %h nor %h", r, seen,
                             old_value[r], new_value[r]));
      if (seen == new_value[r]) new_seen++;
    end
    $display("compare stage: %0d rounds, %0d younger flushes sent, new value committed in %0d",
             ROUNDS, flushes, new_seen);
    if (flushes < ROUNDS / 2) nb_tb_fail($sformatf("only %0d flushes sent", flushes));
  endfunction

endclass

// ----------------------------------------------------------------------------
// Remote write and restore of the same value between execution and replay
// ----------------------------------------------------------------------------
// An older load waits on a partly overlapping store whose data comes late, so
// the target load runs early and is reordered. The other thread writes the
// target and writes its old value back before the older load completes.
class nb_tb_mp_write_restore extends nb_tb_mp_directed;

  localparam int WRITE_OFFSETS = 8;
  localparam int GAPS          = 3;
  localparam int REPEATS       = 2;
  localparam int ROUNDS        = WRITE_OFFSETS * GAPS * REPEATS;
  localparam int DATA_LATE     = 40;

  int        blocker[ROUNDS];
  int        older[ROUNDS];
  int        target[ROUNDS];
  bit [63:0] vaddr[ROUNDS];
  bit [63:0] old_value[ROUNDS];
  bit [63:0] new_value[ROUNDS];
  int        upto[ROUNDS][HARTS];

  int        current;
  longint    round_start;
  longint    executed_at[ROUNDS];
  int        writes_done[ROUNDS];
  longint    replayed[ROUNDS];
  int        replays;

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
    current = ROUNDS;
  endfunction

  virtual function void build_program();
    bit [63:0] blocked;
    for (int r = 0; r < ROUNDS; r++) begin
      blocked  = fresh_line();
      vaddr[r] = fresh_line() + 64'(8 * $urandom_range(7));
      place(0, blocked, 1'b1, 1'b1);
      place(0, vaddr[r], 1'b1, 1'b0);
      place(1, vaddr[r], 1'b1, 1'b0);
      old_value[r]  = initial_value(vaddr[r]);
      new_value[r]  = unique_value(vaddr[r], 8);
      blocker[r]    = add(0, `NB_OP_STORE, blocked, `NB_SZ_WORD);
      older[r]      = add(0, `NB_OP_LOAD, blocked);
      target[r]     = add(0, `NB_OP_LOAD, vaddr[r]);
      void'(add(1, `NB_OP_LOAD, vaddr[r]));
      upto[r][0]    = code[0].size();
      upto[r][1]    = code[1].size();
      executed_at[r] = -1;
      release_op(0, blocker[r], FAR);
      release_op(0, older[r], FAR);
      release_op(0, target[r], FAR);
    end
  endfunction

  function int write_offset(int r);
    return 1 + r % WRITE_OFFSETS;
  endfunction

  function int gap(int r);
    return 1 + (r / WRITE_OFFSETS) % GAPS;
  endfunction

  virtual function void every_cycle();
    nb_tb_inst         inst;
    int                r;
    bit [`NB_PA_W-1:0] paddr;
    r = current;
    if (r >= ROUNDS) return;
    if (cycle == round_start + 1) begin
      addr_at_of[0][blocker[r]] = round_start + 2;
      data_at_of[0][blocker[r]] = round_start + DATA_LATE;
      release_op(0, older[r], round_start + 4);
      release_op(0, target[r], round_start + 5);
    end
    inst = live(0, target[r]);
    if (executed_at[r] < 0 && inst != null && inst.has_value) executed_at[r] = cycle;
    paddr = paddr_of(vaddr[r]);
    if (vifs[0].m_l1rp_req_valid && vifs[0].m_l1rp_req_kind == `NB_RKIND_REPLAY &&
        vifs[0].m_l1rp_req_addr[`NB_PA_W-1:3] == paddr[`NB_PA_W-1:3])
      replayed[r]++;
    if (executed_at[r] < 0) return;
    if (writes_done[r] == 0 && cycle >= executed_at[r] + write_offset(r) &&
        agent_write(vaddr[r], new_value[r]))
      writes_done[r] = 1;
    else if (writes_done[r] == 1 && cycle >= executed_at[r] + write_offset(r) + gap(r) &&
             agent_write(vaddr[r], old_value[r]))
      writes_done[r] = 2;
  endfunction

  virtual task body();
    int skew[HARTS];
    for (int r = 0; r < ROUNDS; r++) begin
      skew        = '{0, $urandom_range(6)};
      current     = r;
      round_start = cycle;
      play(upto[r], skew);
      while (writes_done[r] < 2) @(posedge vifs[0].clk);
    end
    current = ROUNDS;
  endtask

  // The target was reordered and saw its line invalidated, so it replays and
  // finds the old value again, which is no mismatch
  virtual function void final_check();
    for (int r = 0; r < ROUNDS; r++) begin
      if (sink.value_of[0][target[r]] != old_value[r])
        nb_tb_fail($sformatf("round %0d: load committed %h, expected the restored %h", r,
                             sink.value_of[0][target[r]], old_value[r]));
      if (squashes_of[0].exists(target[r]))
        nb_tb_fail($sformatf("round %0d: the write and restore squashed the load", r));
      if (sink.committed_at[0][older[r]] < executed_at[r] + write_offset(r) + gap(r))
        nb_tb_fail($sformatf("testbench: round %0d restored after the older load committed", r));
      if (replayed[r] == 0)
        nb_tb_fail($sformatf("round %0d: reordered load with an invalidated line was not replayed", r));
      else replays++;
    end
    $display("write and restore: %0d rounds, %0d replayed, none squashed", ROUNDS, replays);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Load predicted to wait on a store that is then flushed
// ----------------------------------------------------------------------------
// Training rounds make the load mismatch behind the store. In each later round
// the store's address is held, the load parks on it, and a flush at the
// store's tag removes both. The path is then fetched again, either as before
// or without the store, and must complete.
class nb_tb_mp_pred_flush extends nb_tb_mp_directed;

  // One predictor bank each, so that no op of the group takes the load's bank
  localparam bit [63:0] PC_STORE  = 64'h8000_6000;
  localparam bit [63:0] PC_LOAD   = 64'h8000_6004;
  localparam bit [63:0] PC_HOLDER = 64'h8000_6008;
  localparam bit [63:0] PC_OTHER  = 64'h8000_600C;

  localparam int TRAINING      = 3;
  localparam int FLUSH_OFFSETS = 8;
  localparam int VARIANTS      = 2;
  localparam int ROUNDS        = TRAINING + FLUSH_OFFSETS * VARIANTS;
  localparam int HOLD          = 60;
  localparam int RESOLVE_AFTER = 10;

  int        holder[ROUNDS];
  int        store[ROUNDS];
  int        load[ROUNDS];
  int        upto[ROUNDS][HARTS];

  int        current;
  longint    round_start;
  longint    load_issued[ROUNDS];
  bit        flush_asked[ROUNDS];
  longint    flushed_at[ROUNDS];
  int        parked_flushes;
  bit [31:0] stalls_before;

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
    current = ROUNDS;
  endfunction

  function bit training(int r);
    return r < TRAINING;
  endfunction

  function bit skips_store(int r);
    return !training(r) && ((r - TRAINING) / FLUSH_OFFSETS) % VARIANTS == 1;
  endfunction

  function int flush_offset(int r);
    return (r - TRAINING) % FLUSH_OFFSETS;
  endfunction

  // The hart's own lines, so its single-hart reference checks every value
  virtual function void build_program();
    bit [63:0] line;
    bit [63:0] other;
    for (int r = 0; r < ROUNDS; r++) begin
      line  = fresh_line();
      other = fresh_line();
      place(0, line, 1'b1, 1'b1);
      place(0, other, 1'b1, 1'b1);
      holder[r] = add(0, `NB_OP_STORE, other, `NB_SZ_DOUBLE, PC_HOLDER);
      store[r]  = add(0, `NB_OP_STORE, line + 8, `NB_SZ_DOUBLE, PC_STORE);
      load[r]   = add(0, `NB_OP_LOAD, line + 8, `NB_SZ_DOUBLE, PC_LOAD);
      void'(add(0, `NB_OP_LOAD, other + 16, `NB_SZ_DOUBLE, PC_OTHER));
      for (int i = holder[r]; i < code[0].size(); i++) code[0][i].shared = 1'b0;
      upto[r][0] = code[0].size();
      upto[r][1] = code[1].size();
      load_issued[r] = -1;
      flushed_at[r]  = -1;
      release_op(0, store[r], FAR);
      data_at_of[0][holder[r]] = FAR;
    end
  endfunction

  virtual function void every_cycle();
    nb_tb_inst inst;
    nb_tb_inst held;
    int        r;
    r = current;
    if (r >= ROUNDS) return;
    if (cycle == round_start + 1) begin
      data_at_of[0][holder[r]] = round_start + HOLD;
      release_op(0, load[r], round_start + 3);
      if (training(r)) release_op(0, store[r], round_start + 12);
    end
    inst = live(0, load[r]);
    if (load_issued[r] < 0 && inst != null && inst.addr_issued) load_issued[r] = cycle;
    if (training(r) || load_issued[r] < 0) return;

    // Flush at the store's tag a swept time after the load issued
    if (!flush_asked[r] && cycle >= load_issued[r] + flush_offset(r)) begin
      held = live(0, store[r]);
      flush_asked[r] = 1'b1;
      if (held != null) begin
        harts[0].rob.forced_flush     = 1'b1;
        harts[0].rob.forced_flush_tag = held.tag;
        if (inst != null && !inst.has_value) parked_flushes++;
      end
    end
    if (flush_asked[r] && flushed_at[r] < 0 && harts[0].rob.flush_cycle == cycle) begin
      flushed_at[r] = cycle;
      if (skips_store(r)) harts[0].rob.next_op = load[r];
      else release_op(0, store[r], cycle + RESOLVE_AFTER);
      release_op(0, load[r], cycle + 3);
    end
  endfunction

  virtual task body();
    int skew[HARTS];
    bit [31:0] value;
    skew = '{0, 0};

    // The predictor makes no prediction until its first sweep is over
    repeat (600) @(posedge vifs[0].clk);
    for (int r = 0; r < ROUNDS; r++) begin
      current     = r;
      round_start = cycle;
      if (r == TRAINING) begin
        harts[0].apb.read_counter(`NB_CNT_STALL_PRED, value);
        stalls_before = value;
      end
      play(upto[r], skew);
    end
    current = ROUNDS;
  endtask

  virtual function void final_check();
    int flushed;
    flushed = 0;
    for (int r = TRAINING; r < ROUNDS; r++) if (flushed_at[r] >= 0) flushed++;
    $display("predicted waits: %0d flushes at the store, %0d of them with the load parked or in flight",
             flushed, parked_flushes);
    if (flushed < FLUSH_OFFSETS * VARIANTS / 2)
      nb_tb_fail($sformatf("only %0d flushes removed the predicted store", flushed));
    if (parked_flushes != flushed)
      nb_tb_fail($sformatf("the load waited at only %0d of %0d flushes", parked_flushes, flushed));
  endfunction

endclass
