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

  // Residency set before a round, through the coherence model. A read copy takes write
  // permission from the other L1D, and a line is made writable only where no other L1D holds it.
  function void place(int hart, bit [63:0] vaddr, bit resident, bit writable);
    bit [`NB_LINE_W-1:0] line;
    line = line_of(vaddr);
    if (writable && !resident) $fatal(1, "testbench: line %h placed writable but not resident", line);
    if (writable && coherence.held_elsewhere(hart, line))
      $fatal(1, "testbench: line %h placed writable in hart %0d while another L1D holds it", line, hart);
    harts[hart].l1d.resident.delete(line);
    harts[hart].l1d.writable.delete(line);
    if (resident) begin
      harts[hart].l1d.resident[line] = 1'b1;
      coherence.share(hart, line);
    end
    if (writable) harts[hart].l1d.writable[line] = 1'b1;
    coherence.check_line(line, "placed by the test", cycle);
  endfunction

  function bit [63:0] read_memory(bit [63:0] vaddr, int bytes = 8);
    return coherence.agent_load(paddr_of(vaddr), bytes);
  endfunction

  // Events on a hart's event port in this cycle
  function bit invalidated_now(int hart, bit [`NB_LINE_W-1:0] line);
    return vifs[hart].s_l1ev_inv_valid && vifs[hart].s_l1ev_inv_line == line;
  endfunction

  function bit filled_now(int hart, bit [`NB_LINE_W-1:0] line);
    return vifs[hart].s_l1ev_fill_valid && vifs[hart].s_l1ev_fill_line == line;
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
    $display("coherence: %0d single-writer checks in %0d cycles", coherence.checks, cycle);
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
// Hart 1 polls F then A across a read fence, first from read copies of both
// lines. Hart 0 then stores G, on F's line, which takes write permission for
// it, fills its store buffer with stores to missing lines, and stores A
// (missing), a FENCE.TSO and F. The fill of A is held until F has sat in the
// store buffer with its line writable for HOLD cycles, so that only the
// barrier keeps F from draining first. Hart 1 polls again once the new F is
// in memory.
class nb_tb_mp_dr03 extends nb_tb_mp_directed;

  localparam int ROUNDS     = 24;
  localparam int FILLERS    = 4;
  localparam int POLLS      = 6;
  localparam int SPREAD     = 60;
  localparam int HOLD       = 40;
  localparam int HOLD_LIMIT = 3000;

  int                  store_a[ROUNDS];
  int                  store_f[ROUNDS];
  int                  first_op[ROUNDS];
  int                  poll_f[ROUNDS][POLLS];
  int                  poll_a[ROUNDS][POLLS];
  int                  upto[ROUNDS][HARTS];
  bit [63:0]           value_a[ROUNDS];
  bit [63:0]           value_f[ROUNDS];
  bit [63:0]           old_a[ROUNDS];
  bit [63:0]           old_f[ROUNDS];
  bit [63:0]           vaddr_a[ROUNDS];
  bit [63:0]           vaddr_f[ROUNDS];
  bit [`NB_LINE_W-1:0] line_a[ROUNDS];
  bit [`NB_LINE_W-1:0] line_f[ROUNDS];

  int                  current;
  longint              round_start;
  bit                  started[ROUNDS];
  longint              window_from[ROUNDS];
  int                  window[ROUNDS];
  longint              held_until[ROUNDS];
  longint              written_a[ROUNDS];
  longint              written_f[ROUNDS];
  int                  outcomes[2][2];

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
    current = ROUNDS;
  endfunction

  virtual function bit choose_knobs(nb_tb_cfg cfg, int hart);
    if (!super.choose_knobs(cfg, hart)) return 1'b0;
    if (hart == 0) cfg.l1_fill_delay_max = 60;
    return 1'b1;
  endfunction

  virtual function void build_program();
    bit [63:0] a;
    bit [63:0] f;
    bit [63:0] g;
    int        index;
    for (int r = 0; r < ROUNDS; r++) begin
      a          = fresh_line() + 64'(8 * $urandom_range(7));
      f          = fresh_line() + 64'(8 * $urandom_range(7));
      g          = {f[63:6], 6'h00} + 64'(8 * ((f[5:3] + 1 + $urandom_range(6)) % 8));
      vaddr_a[r] = a;
      vaddr_f[r] = f;
      line_a[r]  = line_of(a);
      line_f[r]  = line_of(f);
      place(1, a, 1'b1, 1'b0);
      place(1, f, 1'b1, 1'b0);
      old_a[r]   = initial_value(a);
      old_f[r]   = initial_value(f);

      for (int p = 0; p < POLLS; p++) begin
        poll_f[r][p] = add(1, `NB_OP_LOAD, f);
        void'(add_fence(1, 4'b0010, 4'b0010));
        poll_a[r][p] = add(1, `NB_OP_LOAD, a);
      end

      first_op[r] = code[0].size();
      void'(add(0, `NB_OP_STORE, g));
      for (int s = 0; s < FILLERS; s++) void'(add(0, `NB_OP_STORE, fresh_line() + 64'(8 * s)));
      store_a[r] = add(0, `NB_OP_STORE, a);
      value_a[r] = code[0][store_a[r]].data;
      void'(add_fence_tso(0));
      store_f[r] = add(0, `NB_OP_STORE, f);
      value_f[r] = code[0][store_f[r]].data;

      upto[r][0] = code[0].size();
      upto[r][1] = code[1].size();
      for (int i = first_op[r]; i < upto[r][0]; i++) release_op(0, i, FAR);
      for (int i = (r == 0) ? 0 : upto[r-1][1]; i < upto[r][1]; i++) release_op(1, i, FAR);
      window_from[r] = -1;
      held_until[r]  = -1;
      written_a[r]   = -1;
      written_f[r]   = -1;
    end
  endfunction

  function bit first_polls_done(int r);
    for (int p = 0; p < POLLS / 2; p++)
      if (!sink.done(1, poll_f[r][p]) || !sink.done(1, poll_a[r][p])) return 1'b0;
    return 1'b1;
  endfunction

  virtual function void every_cycle();
    int r;
    r = current;
    if (r >= ROUNDS) return;

    // First polls from the read copies, the fill of A held from the start
    if (cycle == round_start + 1) begin
      harts[0].l1d.fill_held[line_a[r]] = 1'b1;
      for (int p = 0; p < POLLS / 2; p++) begin
        release_op(1, poll_f[r][p], cycle + 1 + $urandom_range(SPREAD / 4));
        release_op(1, poll_a[r][p], cycle + 1 + $urandom_range(SPREAD / 4));
      end
    end

    // Hart 0 starts once they have committed
    if (!started[r] && cycle > round_start + 1 && first_polls_done(r)) begin
      started[r] = 1'b1;
      for (int i = first_op[r]; i < upto[r][0]; i++) release_op(0, i, cycle + 1 + $urandom_range(4));
    end

    if (written_a[r] < 0 && read_memory(vaddr_a[r]) == value_a[r]) written_a[r] = cycle;
    if (written_f[r] < 0 && read_memory(vaddr_f[r]) == value_f[r]) begin
      written_f[r] = cycle;
      for (int p = POLLS / 2; p < POLLS; p++) begin
        release_op(1, poll_f[r][p], cycle + 1 + $urandom_range(SPREAD / 4));
        release_op(1, poll_a[r][p], cycle + 1 + $urandom_range(SPREAD / 4));
      end
    end

    // F committed behind the barrier with its line writable, A not yet written
    if (held_until[r] < 0) begin
      if (sink.done(0, store_f[r]) && written_a[r] < 0 && harts[0].l1d.writable.exists(line_f[r])) begin
        if (window_from[r] < 0) window_from[r] = cycle;
        window[r]++;
      end
      if (window[r] >= HOLD || cycle >= round_start + HOLD_LIMIT) begin
        harts[0].l1d.fill_held.delete(line_a[r]);
        held_until[r] = cycle;
      end
    end
  endfunction

  virtual task body();
    int skew[HARTS];
    skew = '{0, 0};
    for (int r = 0; r < ROUNDS; r++) begin
      current     = r;
      round_start = cycle;
      play(upto[r], skew);
    end
    current = ROUNDS;
  endtask

  virtual function void final_check();
    bit [63:0] seen_f;
    bit [63:0] seen_a;
    bit        new_f;
    bit        new_a;
    int        reached;
    reached = 0;
    for (int r = 0; r < ROUNDS; r++) begin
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
      $display("dr03_fence_tso round %0d: store F committed behind the FENCE.TSO with its line writable in hart 0 from cycle %0d, A's fill held until cycle %0d (%0d cycles in that state), A written at cycle %0d, F at cycle %0d",
               r, window_from[r], held_until[r], window[r], written_a[r], written_f[r]);
      if (window[r] >= HOLD) reached++;
      else
        nb_tb_fail($sformatf("round %0d: F never sat writable behind the barrier for %0d cycles while A waited",
                             r, HOLD));
      if (written_a[r] < 0 || written_f[r] < 0 || written_f[r] < written_a[r])
        nb_tb_fail($sformatf("round %0d: F written at cycle %0d, A at cycle %0d", r, written_f[r],
                             written_a[r]));
    end
    $display("polls: F old A old %0d, F old A new %0d, F new A new %0d, F new A old %0d",
             outcomes[0][0], outcomes[0][1], outcomes[1][1], outcomes[1][0]);
    $display("dr03_fence_tso: %0d of %0d rounds held F drainable behind the barrier while A missed",
             reached, ROUNDS);
    if (outcomes[1][1] == 0) nb_tb_fail("no poll saw the new F");
    if (outcomes[0][0] == 0) nb_tb_fail("no poll came before the stores");
  endfunction

endclass

// ----------------------------------------------------------------------------
// DR-05: message passing with invalidation and fill timing drawn per round
// ----------------------------------------------------------------------------
// Hart 0 stores B then A. Hart 1 loads A then B. RVWMO rounds add a write fence
// and a read fence. In staged rounds hart 1 holds a read copy of B and none of
// A, the fill of A is held, and hart 0 starts only once the load of B has
// read the old B, so its write of B must take write permission and invalidate
// hart 1's copy before A is written and filled. Drawn rounds take residency
// and timing at random, every copy legal.
class nb_tb_mp_dr05 extends nb_tb_mp_directed;

  localparam int ROUNDS     = 300;
  localparam int SKEW_MAX   = 24;
  localparam int STAGE_WAIT = 300;

  int                  load_a[ROUNDS];
  int                  load_b[ROUNDS];
  int                  first_op[ROUNDS];
  bit [63:0]           value_a[ROUNDS];
  bit [63:0]           value_b[ROUNDS];
  bit [63:0]           old_a[ROUNDS];
  bit [63:0]           old_b[ROUNDS];
  bit [63:0]           vaddr_a[ROUNDS];
  bit [63:0]           vaddr_b[ROUNDS];
  bit [`NB_LINE_W-1:0] line_a[ROUNDS];
  bit [`NB_LINE_W-1:0] line_b[ROUNDS];
  int                  upto[ROUNDS][HARTS];
  int                  outcomes[2][2];
  int                  squashed;

  int                  current;
  longint              round_start;
  bit                  released[ROUNDS];
  longint              b_read_at[ROUNDS];
  bit [63:0]           b_early[ROUNDS];
  bit                  b_ahead[ROUNDS];
  longint              b_inv_at[ROUNDS];
  longint              a_fill_at[ROUNDS];
  longint              a_written[ROUNDS];

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
    current = ROUNDS;
  endfunction

  function bit staged(int r);
    return r % 2 == 1;
  endfunction

  virtual function void build_program();
    bit fenced;
    int index;
    fenced = mode == `NB_MODE_RVWMO;
    for (int r = 0; r < ROUNDS; r++) begin
      vaddr_a[r] = fresh_line() + 64'(8 * $urandom_range(7));
      vaddr_b[r] = fresh_line() + 64'(8 * $urandom_range(7));
      line_a[r]  = line_of(vaddr_a[r]);
      line_b[r]  = line_of(vaddr_b[r]);
      old_a[r]   = initial_value(vaddr_a[r]);
      old_b[r]   = initial_value(vaddr_b[r]);
      first_op[r] = code[0].size();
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
      if (staged(r)) for (int i = first_op[r]; i < upto[r][0]; i++) release_op(0, i, FAR);
      b_read_at[r] = -1;
      b_inv_at[r]  = -1;
      a_fill_at[r] = -1;
      a_written[r] = -1;
    end
  endfunction

  virtual function void every_cycle();
    nb_tb_inst inst_a;
    nb_tb_inst inst_b;
    int        r;
    r = current;
    if (r >= ROUNDS) return;

    // The early value of B, and whether A had none yet
    inst_a = live(1, load_a[r]);
    inst_b = live(1, load_b[r]);
    if (b_read_at[r] < 0 && inst_b != null && inst_b.has_value) begin
      b_read_at[r] = cycle;
      b_early[r]   = inst_b.value;
      b_ahead[r]   = inst_a != null && !inst_a.has_value;
    end
    if (b_read_at[r] >= 0 && b_inv_at[r] < 0 && invalidated_now(1, line_b[r])) b_inv_at[r] = cycle;
    if (b_inv_at[r] >= 0 && a_fill_at[r] < 0 && filled_now(1, line_a[r])) a_fill_at[r] = cycle;

    if (staged(r) && !released[r] && (b_read_at[r] >= 0 || cycle >= round_start + STAGE_WAIT)) begin
      released[r] = 1'b1;
      for (int i = first_op[r]; i < upto[r][0]; i++) release_op(0, i, cycle + 1 + $urandom_range(4));
    end
    if (a_written[r] < 0 && read_memory(vaddr_a[r]) == value_a[r]) begin
      a_written[r] = cycle;
      harts[1].l1d.fill_held.delete(line_a[r]);
    end
  endfunction

  // Residency and timing are drawn for every round
  virtual task body();
    int skew[HARTS];
    bit held_a;
    bit held_b;
    for (int r = 0; r < ROUNDS; r++) begin
      current     = r;
      round_start = cycle;
      if (staged(r)) begin
        place(1, vaddr_b[r], 1'b1, 1'b0);
        place(0, vaddr_b[r], $urandom_range(1), 1'b0);
        harts[1].l1d.fill_held[line_a[r]] = 1'b1;
      end else begin
        held_a = $urandom_range(9) < 3;
        held_b = $urandom_range(9) < 8;
        place(1, vaddr_a[r], held_a, 1'b0);
        place(1, vaddr_b[r], held_b, 1'b0);
        if ($urandom_range(1)) place(0, vaddr_a[r], 1'b1, !held_a && $urandom_range(1));
        if ($urandom_range(1)) place(0, vaddr_b[r], 1'b1, !held_b && $urandom_range(1));
      end
      for (int h = 0; h < HARTS; h++) begin
        harts[h].cfg.l1_fill_delay_max = $urandom_range(40, 2);
        harts[h].cfg.l1_inv_per_mille  = $urandom_range(1) ? $urandom_range(100) : 0;
        harts[h].cfg.issue_delay_max   = $urandom_range(6);
        skew[h]                        = $urandom_range(SKEW_MAX);
      end
      play(upto[r], skew);
    end
    current = ROUNDS;
  endtask

  virtual function void final_check();
    bit [63:0] seen_a;
    bit [63:0] seen_b;
    bit        new_a;
    bit        new_b;
    bit        reached;
    int        reached_staged;
    int        reached_drawn;
    reached_staged = 0;
    reached_drawn  = 0;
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

      // The review case: B read early, then invalidated, then A filled with its new value
      reached = b_ahead[r] && b_early[r] == old_b[r] && b_inv_at[r] > b_read_at[r] &&
                a_fill_at[r] > b_inv_at[r] && new_a;
      if (reached) begin
        $display("dr05_tso_mp round %0d (%s): younger load read B=%h at cycle %0d, B invalidated at cycle %0d before A's fill at cycle %0d, older load read A=%h, B committed %h%s",
                 r, nb_tb_pick(staged(r), "staged", "drawn"), b_early[r], b_read_at[r], b_inv_at[r],
                 a_fill_at[r], seen_a, seen_b,
                 nb_tb_pick(squashes_of[1].exists(load_b[r]), " after a squash", ""));
        if (staged(r)) reached_staged++;
        else reached_drawn++;
      end else if (staged(r))
        nb_tb_fail($sformatf("staged round %0d missed the case: B read at cycle %0d (%s A, value %h), invalidated at cycle %0d, A filled at cycle %0d",
                             r, b_read_at[r], nb_tb_pick(b_ahead[r], "ahead of", "after"), b_early[r],
                             b_inv_at[r], a_fill_at[r]));
    end
    $display("outcomes: A old B old %0d, A old B new %0d, A new B new %0d, A new B old %0d",
             outcomes[0][0], outcomes[0][1], outcomes[1][1], outcomes[1][0]);
    $display("loads of B squashed by their replay: %0d", squashed);
    $display("dr05_tso_mp: the case was reached in %0d of %0d staged rounds and %0d of %0d drawn rounds",
             reached_staged, ROUNDS / 2, reached_drawn, ROUNDS - ROUNDS / 2);
    if (outcomes[1][1] == 0 || outcomes[0][0] == 0)
      nb_tb_fail("the rounds never produced both ordered outcomes");
  endfunction

endclass

// ----------------------------------------------------------------------------
// DR-06: SC long after the lock timed out, the other hart storing meanwhile
// ----------------------------------------------------------------------------
// Both harts start with a read copy of the line, so the LR's locked read takes
// write permission and invalidates hart 1's copy. The remote store comes a
// swept time after the lock. Early in the sweep its write meets the lock and
// the invalidation it asks for is deferred to the timeout unlock. Later it
// meets an unlocked line, and the fill that grants it write permission is held
// until the SC has answered, so the SC comes after the timeout and before the
// remote store's invalidation.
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

  longint              deferred_at[ROUNDS];
  longint              unlock_at[ROUNDS];
  longint              invalidated_at[ROUNDS];
  longint              answered_at[ROUNDS];
  longint              written_at[ROUNDS];
  bit [7:0]            sc_tag[ROUNDS];
  bit                  sc_tag_known[ROUNDS];
  longint              lock_at[ROUNDS];

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
    current = ROUNDS;
  endfunction

  virtual function void build_program();
    for (int r = 0; r < ROUNDS; r++) begin
      target[r] = fresh_line() + 64'(8 * $urandom_range(7));
      line[r]   = line_of(target[r]);
      place(0, target[r], 1'b1, 1'b0);
      place(1, target[r], 1'b1, 1'b0);
      load_reserved[r]     = add(0, `NB_OP_LR, target[r]);
      store_conditional[r] = add(0, `NB_OP_SC, target[r]);
      remote[r]            = add(1, `NB_OP_STORE, target[r]);
      release_op(0, store_conditional[r], FAR);
      release_op(1, remote[r], FAR);
      upto[r][0] = code[0].size();
      upto[r][1] = code[1].size();
      lock_at[r]        = -1;
      deferred_at[r]    = -1;
      unlock_at[r]      = -1;
      invalidated_at[r] = -1;
      answered_at[r]    = -1;
      written_at[r]     = -1;
    end
  endfunction

  // The remote store comes a swept time after the lock, the SC well after the timeout
  virtual function void every_cycle();
    nb_tb_inst inst;
    int        r;

    // A remote store may land after its round has ended
    for (int k = 0; k < ROUNDS && k <= current; k++)
      if (lock_at[k] >= 0 && written_at[k] < 0 && read_memory(target[k]) == code[1][remote[k]].data)
        written_at[k] = cycle;

    r = current;
    if (r >= ROUNDS) return;
    if (granted_at < 0 && harts[0].l1d.holds_lock(line[r])) begin
      granted_at = cycle;
      lock_at[r] = cycle;
      release_op(1, remote[r], cycle + 1 + r * STEP);
    end
    if (data_at_of[0][store_conditional[r]] == FAR && sink.done(0, load_reserved[r]))
      release_op(0, store_conditional[r], cycle + SC_DELAY);
    if (lock_at[r] < 0) return;

    // What the lock holder sees
    if (deferred_at[r] < 0 && line[r] inside {harts[0].l1d.deferred}) deferred_at[r] = cycle;
    if (unlock_at[r] < 0 && vifs[0].m_l1wr_req_valid && vifs[0].m_l1wr_req_unlock &&
        vifs[0].m_l1wr_req_line == line[r])
      unlock_at[r] = cycle;
    if (invalidated_at[r] < 0 && invalidated_now(0, line[r])) invalidated_at[r] = cycle;
    inst = live(0, store_conditional[r]);
    if (inst != null) begin
      sc_tag[r]       = inst.tag;
      sc_tag_known[r] = 1'b1;
    end
    if (answered_at[r] < 0 && sc_tag_known[r] && vifs[0].m_late_valid &&
        vifs[0].m_late_tag == sc_tag[r])
      answered_at[r] = cycle;

    // A deferred write goes ahead once its invalidation is reported, any other after the SC
    if (answered_at[r] >= 0 || (deferred_at[r] >= 0 && invalidated_at[r] >= 0))
      harts[1].l1d.fill_held.delete(line[r]);
  endfunction

  virtual task body();
    int skew[HARTS];
    skew = '{0, 0};
    for (int r = 0; r < ROUNDS; r++) begin
      current    = r;
      granted_at = -1;
      harts[1].l1d.fill_held[line[r]] = 1'b1;
      play(upto[r], skew);
    end
    current = ROUNDS;
  endtask

  virtual function void final_check();
    int  failed;
    int  deferred;
    int  before_invalidation;
    bit  late;
    failed              = 0;
    deferred            = 0;
    before_invalidation = 0;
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

      late = invalidated_at[r] < 0 || invalidated_at[r] > answered_at[r];
      $display("dr06_sc_timeout round %0d: lock at cycle %0d, %s, timeout unlock sent at cycle %0d, hart 0 invalidated at cycle %0d, SC answered %0d at cycle %0d%s, remote store written at cycle %0d",
               r, lock_at[r],
               nb_tb_pick(deferred_at[r] >= 0,
                          $sformatf("remote write refused for the lock at cycle %0d", deferred_at[r]),
                          "remote write after the lock"),
               unlock_at[r], invalidated_at[r], sink.value_of[0][store_conditional[r]], answered_at[r],
               nb_tb_pick(late, " before the remote invalidation", ""), written_at[r]);
      if (lock_at[r] < 0 || unlock_at[r] < 0 || answered_at[r] <= unlock_at[r])
        nb_tb_fail($sformatf("round %0d: the SC did not come after the timeout unlock", r));
      if (deferred_at[r] >= 0 && (unlock_at[r] < 0 || deferred_at[r] >= unlock_at[r]))
        nb_tb_fail($sformatf("round %0d: invalidation deferred at cycle %0d, after the unlock at cycle %0d",
                             r, deferred_at[r], unlock_at[r]));
      if (written_at[r] < 0) nb_tb_fail($sformatf("round %0d: the remote store was never written", r));
      else if (deferred_at[r] >= 0 && written_at[r] > answered_at[r])
        nb_tb_fail($sformatf("round %0d: the deferred remote store was written only after the SC", r));
      if (deferred_at[r] >= 0) deferred++;
      if (answered_at[r] > unlock_at[r] && late) before_invalidation++;
    end
    $display("SC after the lock timeout: %0d of %0d failed as required", failed, ROUNDS);
    $display("dr06_sc_timeout: %0d rounds with the remote invalidation deferred by the lock, %0d with the SC after the timeout and before the remote invalidation",
             deferred, before_invalidation);
    if (deferred == 0) nb_tb_fail("no remote write met the lock");
    if (before_invalidation == 0) nb_tb_fail("no SC came after the timeout and before the remote invalidation");
  endfunction

endclass

// ----------------------------------------------------------------------------
// SR-2: both harts spin on LR/SC, AMO and stores to one line
// ----------------------------------------------------------------------------
// Both harts start with a read copy of the line, so every lock, store and AMO
// takes write permission through the coherence model, and a write that meets
// the other hart's lock has its invalidation deferred to the unlock.
class nb_tb_mp_sr2 extends nb_tb_mp_directed;

  localparam int PAIRS      = 40;
  localparam int SPIN_EVERY = 5;
  localparam int SPINS      = 3;

  int                  conditionals[HARTS][$];
  int                  stores_of_hart1[$];
  int                  successes[HARTS];
  bit [`NB_LINE_W-1:0] line;
  int                  owner;
  int                  handovers;
  longint              first_handover;

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    super.new(vif0, vif1);
    owner          = -1;
    first_handover = -1;
  endfunction

  virtual function void build_program();
    bit [63:0] target;
    int        index;
    target = fresh_line() + 64'(8 * $urandom_range(7));
    line   = line_of(target);
    for (int h = 0; h < HARTS; h++) place(h, target, 1'b1, 1'b0);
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

  // A lock granted in one hart after the last one was held by the other
  virtual function void every_cycle();
    for (int h = 0; h < HARTS; h++)
      if (harts[h].l1d.holds_lock(line) && owner != h) begin
        if (owner >= 0) begin
          handovers++;
          if (first_handover < 0) first_handover = cycle;
        end
        owner = h;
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
    int deferred;
    int relocked;
    deferred = 0;
    relocked = 0;
    for (int h = 0; h < HARTS; h++) begin
      foreach (conditionals[h][i])
        if (sink.value_of[h][conditionals[h][i]] == 0) successes[h]++;
      $display("hart %0d: %0d of %0d SC succeeded", h, successes[h], conditionals[h].size());
      if (successes[h] != conditionals[h].size())
        nb_tb_fail($sformatf("hart %0d: %0d SC failed right behind their LR", h,
                             conditionals[h].size() - successes[h]));
      $display("sr2_spin: hart %0d took %0d locks, deferred %0d invalidations (longest %0d cycles), released them at %0d unlocks and locked the line again after %0d of those",
               h, harts[h].l1d.locks, harts[h].l1d.deferrals, harts[h].l1d.longest_deferral,
               harts[h].l1d.deferred_unlocks, harts[h].l1d.relocks);
      deferred += harts[h].l1d.deferred_unlocks;
      relocked += harts[h].l1d.relocks;
    end
    $display("sr2_spin: the lock passed between the harts %0d times, first at cycle %0d, and %0d writes waited for an unlock",
             handovers, first_handover, coherence.permission_waits);
    foreach (stores_of_hart1[i])
      if (!sink.done(1, stores_of_hart1[i])) nb_tb_fail("a store of hart 1 never committed");
    if (handovers == 0) nb_tb_fail("the lock never passed from one hart to the other");
    if (deferred == 0) nb_tb_fail("no invalidation was deferred by a lock and released at its unlock");
    if (relocked == 0) nb_tb_fail("no line was locked again after an unlock that released a deferred invalidation");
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

  // L1D requests of each half, by page offset
  bit [11:0] first_offset[ROUNDS];
  bit [11:0] second_offset[ROUNDS];
  longint    first_reads[ROUNDS][$];
  longint    second_reads[ROUNDS][$];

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
      first_offset[r]  = paddr_of(start);
      second_offset[r] = paddr_of(second);
      void'(add(1, `NB_OP_LOAD, second));
      void'(add(1, `NB_OP_LOAD, second));
      upto[r][0] = code[0].size();
      upto[r][1] = code[1].size();
      release_op(0, crossing[r], FAR);
      stored_at[r] = -1;
      issued_at[r] = -1;
    end
  endfunction

  function void note_read(int r, bit [11:0] offset);
    if (offset == first_offset[r]) first_reads[r].push_back(cycle);
    else if (offset == second_offset[r]) second_reads[r].push_back(cycle);
  endfunction

  // The store lands between the halves when it comes after a first-half read and no later than
  // the answer to the second-half read that follows it
  function longint half_before(int r);
    for (int i = 0; i < first_reads[r].size(); i++)
      for (int j = 0; j < second_reads[r].size(); j++)
        if (first_reads[r][i] < stored_at[r] && second_reads[r][j] >= first_reads[r][i] &&
            stored_at[r] <= second_reads[r][j] + 2)
          return first_reads[r][i];
    return -1;
  endfunction

  function longint half_after(int r, longint first);
    for (int j = 0; j < second_reads[r].size(); j++)
      if (second_reads[r][j] >= first) return second_reads[r][j];
    return -1;
  endfunction

  virtual function void every_cycle();
    nb_tb_inst inst;
    int        r;
    r = current;
    if (r >= ROUNDS) return;
    if (cycle == round_start + 1) release_op(0, crossing[r], round_start + ISSUE_AT);
    inst = live(0, crossing[r]);
    if (issued_at[r] < 0 && inst != null && inst.addr_issued) issued_at[r] = cycle;
    if (vifs[0].m_l1ld0_req_valid) note_read(r, vifs[0].m_l1ld0_req_offset);
    if (vifs[0].m_l1ld1_req_valid) note_read(r, vifs[0].m_l1ld1_req_offset);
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
    int        between;
    longint    first;
    between = 0;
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
      first = half_before(r);
      if (first >= 0) begin
        between++;
        $display("cross_inv round %0d: first half read at cycle %0d, second line written and invalidated at cycle %0d, second half read at cycle %0d, load returned the %s second line%s",
                 r, first, stored_at[r], half_after(r, first),
                 nb_tb_pick(seen == expected_new, "new", "old"),
                 nb_tb_pick(squashes_of[0].exists(crossing[r]), " after a squash", ""));
      end
    end
    $display("crossing loads: second line old %0d, new %0d, squashed %0d of %0d", second_old,
             second_new, squashed, ROUNDS);
    $display("cross_inv: the second line was invalidated between the halves in %0d of %0d rounds",
             between, ROUNDS);
    if (second_old == 0 || second_new == 0)
      nb_tb_fail("the sweep never put the store on both sides of the load");
    if (between == 0) nb_tb_fail("the sweep never put the invalidation between the halves");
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
  longint            stored_at[ROUNDS];
  longint            flush_at[ROUNDS];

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
      stored_at[r] = -1;
      flush_at[r]  = -1;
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

    if (!stored[r] && cycle >= replay_at[r] + store_offset(r)) begin
      stored[r] = agent_write(vaddr[r], new_value[r]);
      if (stored[r]) stored_at[r] = cycle;
    end
    if (flushed[r] && flush_at[r] < 0 && harts[0].rob.flush_cycle >= replay_at[r])
      flush_at[r] = harts[0].rob.flush_cycle;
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

  // The load commits what its last replay read returned. The compare stage is three cycles after
  // the replay request (merge, data, compare).
  virtual function void final_check();
    bit [63:0] seen;
    int        at_compare;
    at_compare = 0;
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
      if (stored_at[r] == replay_at[r] + 3 && flush_at[r] > replay_at[r] && flush_at[r] <= stored_at[r]) begin
        at_compare++;
        $display("compare_inv_flush round %0d: replay read at cycle %0d, line invalidated at cycle %0d with the load in compare, younger flush at cycle %0d, load committed the %s value",
                 r, replay_at[r], stored_at[r], flush_at[r],
                 nb_tb_pick(seen == new_value[r], "new", "old"));
      end
    end
    $display("compare stage: %0d rounds, %0d younger flushes sent, new value committed in %0d",
             ROUNDS, flushes, new_seen);
    $display("compare_inv_flush: %0d rounds put the invalidation in the compare stage with a younger flush in flight",
             at_compare);
    if (flushes < ROUNDS / 2) nb_tb_fail($sformatf("only %0d flushes sent", flushes));
    if (at_compare == 0)
      nb_tb_fail("no invalidation arrived in the compare stage with a younger flush in flight");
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
  bit [63:0] early_value[ROUNDS];
  longint    written_at[ROUNDS];
  longint    restored_at[ROUNDS];
  longint    replay_read_at[ROUNDS];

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
      executed_at[r]    = -1;
      written_at[r]     = -1;
      restored_at[r]    = -1;
      replay_read_at[r] = -1;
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
    if (executed_at[r] < 0 && inst != null && inst.has_value) begin
      executed_at[r] = cycle;
      early_value[r] = inst.value;
    end
    paddr = paddr_of(vaddr[r]);
    if (vifs[0].m_l1rp_req_valid && vifs[0].m_l1rp_req_kind == `NB_RKIND_REPLAY &&
        vifs[0].m_l1rp_req_addr[`NB_PA_W-1:3] == paddr[`NB_PA_W-1:3]) begin
      replayed[r]++;
      if (writes_done[r] == 2 && replay_read_at[r] < 0) replay_read_at[r] = cycle;
    end
    if (executed_at[r] < 0) return;
    if (writes_done[r] == 0 && cycle >= executed_at[r] + write_offset(r) &&
        agent_write(vaddr[r], new_value[r])) begin
      writes_done[r] = 1;
      written_at[r]  = cycle;
    end else if (writes_done[r] == 1 && cycle >= executed_at[r] + write_offset(r) + gap(r) &&
                 agent_write(vaddr[r], old_value[r])) begin
      writes_done[r]  = 2;
      restored_at[r]  = cycle;
    end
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
      $display("write_restore round %0d: load read %h at cycle %0d, line written at cycle %0d and restored at cycle %0d, replay read at cycle %0d, load committed %h%s",
               r, early_value[r], executed_at[r], written_at[r], restored_at[r], replay_read_at[r],
               sink.value_of[0][target[r]],
               nb_tb_pick(squashes_of[0].exists(target[r]), " after a squash", " with no squash"));
      if (early_value[r] != old_value[r] || replay_read_at[r] < 0)
        nb_tb_fail($sformatf("round %0d: the load did not read the old value early and replay after the restore", r));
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
  bit [31:0] stalls_after;
  bit        parked[ROUNDS];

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
        if (inst != null && !inst.has_value) begin
          parked_flushes++;
          parked[r] = 1'b1;
        end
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
    harts[0].apb.read_counter(`NB_CNT_STALL_PRED, value);
    stalls_after = value;
  endtask

  virtual function void final_check();
    int flushed;
    flushed = 0;
    for (int r = TRAINING; r < ROUNDS; r++) begin
      if (flushed_at[r] >= 0) flushed++;
      $display("pred_flushed round %0d: load issued at cycle %0d, %s at cycle %0d, path fetched again %s, load committed at cycle %0d",
               r, load_issued[r],
               nb_tb_pick(parked[r], "flush at the predicted store's tag with the load waiting",
                          "flush at the store's tag with the load done"),
               flushed_at[r], nb_tb_pick(skips_store(r), "without the store", "with the store"),
               sink.committed_at[0][load[r]]);
    end
    $display("pred_flushed: %0d stall cycles on a predicted store after training",
             stalls_after - stalls_before);
    if (stalls_after == stalls_before) nb_tb_fail("no load waited on a predicted store after training");
    $display("predicted waits: %0d flushes at the store, %0d of them with the load parked or in flight",
             flushed, parked_flushes);
    if (flushed < FLUSH_OFFSETS * VARIANTS / 2)
      nb_tb_fail($sformatf("only %0d flushes removed the predicted store", flushed));
    if (parked_flushes != flushed)
      nb_tb_fail($sformatf("the load waited at only %0d of %0d flushes", parked_flushes, flushed));
  endfunction

endclass
