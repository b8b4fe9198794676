// ============================================================================
// nb_tb_system.svh : two harts over one coherent memory
// ============================================================================

// ----------------------------------------------------------------------------
// Committed values of litmus threads, by hart and op index
// ----------------------------------------------------------------------------
class nb_tb_litmus_sink extends nb_tb_board;

  bit [63:0] value_of[int][int];

  function new(nb_tb_pagemap pagemap, nb_tb_mem mem);
    super.new(pagemap, mem);
  endfunction

  virtual function void commit(int hart, nb_tb_inst inst);
    committed++;
    if (inst.op.kind == `NB_OP_LOAD)
      value_of[hart][inst.op.index] = inst.has_late ? inst.late_value : inst.value;
  endfunction

endclass

class nb_tb_system;

  localparam int     HARTS             = 2;
  localparam longint WATCHDOG          = 20000;
  localparam longint QUIET             = 300;
  localparam int     TARGET_REPLAY_PCT = 25;
  localparam int     LITMUS_RUNS       = 500;
  localparam int     LITMUS_SKEW_MAX   = 16;
  localparam int     AGENT_DELAY_MAX   = 4;
  localparam int     AGENT_LATE_MAX    = 24;
  localparam longint LITMUS_VA         = 64'h0000_0040_0000_0000;
  localparam int     LINES_PER_PAGE    = 64;
  localparam int     FILTER_PERIOD     = 125;
  localparam int     RESETS            = 3;
  localparam int     RESET_GAP_MIN     = 150;
  localparam int     RESET_GAP_MAX     = 900;
  localparam int     HEAD_WAIT_MAX     = 4000;
  localparam int     HEAD_DELAY_MAX    = 12;

  virtual nb_lsu_if  vifs[HARTS];
  nb_tb_env          harts[HARTS];
  nb_tb_coherence    coherence;
  nb_tb_board        board;
  nb_tb_values       values;
  nb_tb_pagemap      pagemap;
  nb_tb_agent        agents[$];
  nb_tb_head_watch   watches[HARTS];
  bit                used_ppn[bit [`NB_PA_W-13:0]];
  bit                private_line[HARTS][bit [`NB_LINE_W-1:0]];
  bit [63:0]         litmus_page;
  bit                litmus_line_used[int];

  string             test;
  bit                mode;
  bit [1:0]          filter;
  longint            cycle;
  longint            last_activity;
  bit                traffic;
  bit                paused[HARTS];
  int                reset_left[HARTS];
  event              reset_released[HARTS];
  int                resets[HARTS];
  int                kind_resets[string];
  int                state_resets[int];
  int                written_resets[string];
  int                lock_resets;
  int                agent_reader_runs;
  string             agent_threads;

  function new(virtual nb_lsu_if vif0, virtual nb_lsu_if vif1);
    vifs[0]   = vif0;
    vifs[1]   = vif1;
    coherence = new();
    values    = new();
    pagemap   = new();
    cycle     = 0;
  endfunction

  static function bit owns(string test);
    if (test.len() > 7 && test.substr(0, 6) == "litmus_") return 1'b1;
    return test == "litmus" || test == "mp_random" || test == "mp_snoop" || test == "mp_miss" ||
           test == "mp_noreorder" || test == "mp_replay_all" || test == "mp_target" ||
           test == "mp_reset" || test == "mp_reset_one" || test == "mp_faults";
  endfunction

  function bit litmus_test();
    return test.substr(0, 5) == "litmus";
  endfunction

  function nb_tb_graph_mode_e graph_mode();
    return (mode == `NB_MODE_TSO) ? NB_GRAPH_TSO : NB_GRAPH_RVWMO;
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================
  function nb_tb_cfg make_cfg();
    nb_tb_cfg cfg;
    bit       ok;
    cfg           = new();
    cfg.test_name = test;
    if (test == "mp_target")
      ok = cfg.randomize() with {
        num_ops == 3000;
        load_pct == 67;
        aligned_pct == 90;
        line_cross_pct == 2;
        page_cross_pct == 0;
        alias_pct == 0;
        io_pct == 0;
        atomic_pct == 0;
        fence_pct == 0;
        alloc_idle_pct == 10;
        issue_delay_max == 2;
        issue_idle_pct == 5;
        commit_idle_pct == 5;
        flush_per_mille == 0;
        wrong_path_pct == 0;
        gap_max == 0;
        l1_warm_pct == 100;
        l1_retry_pct == 0;
        l1_mshrs == 8;
        l1_fill_delay_max == 20;
        l1_inv_per_mille == 20;
        l1_uncached_miss_pct == 0;
        tlb_miss_pct == 0;
        filter == 0;
      };
    else if (litmus_test())
      ok = cfg.randomize() with {
        alias_pct == 0;
        io_pct == 0;
        wrong_path_pct == 0;
        l1_uncached_miss_pct == 0;
      };
    else if (test == "mp_faults")
      ok = cfg.randomize() with {
        num_ops inside {[800 : 1500]};
        alias_pct == 0;
        page_cross_pct == 0;
        fault_pct inside {[3 : 8]};
        atomic_pct inside {[0 : 4]};
        fence_pct inside {[0 : 3]};
        tlb_miss_pct inside {[0 : 10]};
      };
    else if (test == "mp_reset" || test == "mp_reset_one")
      ok = cfg.randomize() with {
        num_ops inside {[1000 : 1800]};
        alias_pct == 0;
        page_cross_pct == 0;
        fault_pct inside {[0 : 2]};
        atomic_pct inside {[2 : 5]};
        io_pct inside {[1 : 2]};
        fence_pct inside {[0 : 3]};
      };
    else
      ok = cfg.randomize() with {
        num_ops inside {[800 : 2000]};
        alias_pct == 0;
        page_cross_pct == 0;
        atomic_pct inside {[0 : 4]};
        fence_pct inside {[0 : 3]};
      };
    if (!ok) $fatal(1, "unsatisfiable knobs for %s", test);
    if (test == "mp_reset" || test == "mp_reset_one") cfg.reset_count = RESETS;

    // The address check stays as drawn through resets, which restart its counter and table
    if (test == "mp_reset" || test == "mp_reset_one" || test == "mp_faults") cfg.achk = $urandom_range(1);
    return cfg;
  endfunction

  function void configure_harts();
    nb_tb_cfg cfg[HARTS];
    for (int h = 0; h < HARTS; h++) cfg[h] = make_cfg();
    case (test)
      "mp_snoop":      cfg[0].filter = `NB_FILTER_NUS_NRS;
      "mp_miss":       cfg[0].filter = `NB_FILTER_NUS_NRM;
      "mp_noreorder":  cfg[0].filter = `NB_FILTER_NO_REORD;
      "mp_replay_all": cfg[0].filter = `NB_FILTER_ALL;
      default: ;
    endcase
    for (int h = 0; h < HARTS; h++) begin
      cfg[h].mode   = cfg[0].mode;
      cfg[h].filter = cfg[0].filter;
      cfg[h].achk        = cfg[0].achk;
      cfg[h].achk_toggle = cfg[0].achk_toggle;
      cfg[h].override();
      harts[h]      = new(vifs[h]);
      harts[h].cfg  = cfg[h];
    end
    mode   = cfg[0].mode;
    filter = cfg[0].filter;
    for (int h = 0; h < HARTS; h++) begin
      $display("cfg: hart %0d", h);
      cfg[h].print();
    end
  endfunction

  // ==========================================================================
  // Address map, identical for both harts
  // ==========================================================================
  function bit [`NB_PA_W-13:0] fresh_ppn();
    bit [`NB_PA_W-13:0] ppn;
    do ppn = {$urandom(), $urandom()}; while (used_ppn.exists(ppn));
    used_ppn[ppn] = 1'b1;
    return ppn;
  endfunction

  function bit [63:0] fresh_pages(int pages, bit io);
    bit [63:0] vaddr;
    bit        taken;
    do begin
      vaddr        = {$urandom(), $urandom()};
      vaddr[11:0]  = '0;
      vaddr[63:47] = vaddr[47] ? '1 : '0;
      taken        = 1'b0;
      for (int p = 0; p < pages; p++) if (pagemap.pages.exists(vaddr[63:12] + p)) taken = 1'b1;
    end while (taken || vaddr[63:12] + pages - 1 < vaddr[63:12]);
    for (int p = 0; p < pages; p++) pagemap.map(vaddr[63:12] + p, fresh_ppn(), io, `NB_TLB_OK);
    return vaddr;
  endfunction

  // A run of lines that may straddle the boundary of two pages
  function nb_tb_area fresh_area(int lines);
    nb_tb_area area;
    area       = new();
    area.lines = lines;
    area.base  = fresh_pages(2, 1'b0) + 64'h1000 - 64'(64 * $urandom_range(lines));
    return area;
  endfunction

  function bit [`NB_LINE_W-1:0] line_of(bit [63:0] vaddr);
    return board.paddr_of(vaddr) >> 6;
  endfunction

  // ==========================================================================
  // Build
  // ==========================================================================
  function void build_harts(nb_tb_board sink);
    board           = sink;
    coherence.board = sink;
    for (int h = 0; h < HARTS; h++) begin
      nb_tb_env env;
      env        = harts[h];
      env.golden = new(pagemap);
      env.tlb    = new(vifs[h], env.cfg, pagemap);
      env.l1d    = new(vifs[h], env.cfg, coherence.mem, coherence, h);
      env.golden.device = env.l1d.device;
      env.rob    = new(vifs[h], env.cfg, env.golden);
      env.rob.board = sink;
      env.rob.hart  = h;
      watches[h]    = new(vifs[h], env.rob, pagemap);

      // The target run issues as an age-ordered scheduler does
      env.rob.oldest_first = (test == "mp_target");
    end
  endfunction

  function void build_random();
    nb_tb_area   shared_area;
    nb_tb_area   private_area[HARTS];
    bit [63:0]   device_page[HARTS];
    bit [63:0]   fault_page[2];
    nb_tb_mp_gen gen;
    nb_tb_board  sink;
    int unsigned shared_pct;

    sink = new(pagemap, coherence.mem);
    build_harts(sink);
    shared_area = fresh_area(test == "mp_target" ? 8 : $urandom_range(12, 2));
    shared_pct  = (test == "mp_target") ? 25 : $urandom_range(80, 20);

    // A page fault and an access fault page, each between two good pages
    for (int f = 0; f < 2; f++) begin
      fault_page[f] = fresh_pages(3, 1'b0) + 64'h1000;
      pagemap.map(fault_page[f][63:12], fresh_ppn(), 1'b0, f == 0 ? `NB_TLB_PAGE : `NB_TLB_ACCESS);
    end
    $display("cfg: %0d shared lines from VA %h, %0d%% of ops shared", shared_area.lines,
             shared_area.base, shared_pct);
    for (int h = 0; h < HARTS; h++) begin
      private_area[h] = fresh_area(test == "mp_target" ? 32 : $urandom_range(24, 4));
      device_page[h]  = fresh_pages(1, 1'b1);
      for (int l = 0; l < private_area[h].lines; l++)
        private_line[h][line_of(private_area[h].line_address(l))] = 1'b1;
      for (int l = 0; l < 4; l++) private_line[h][line_of(device_page[h] + 64 * l)] = 1'b1;
      gen = new(harts[h].cfg, h, pagemap, values, shared_area, private_area[h], device_page[h],
                shared_pct);
      gen.fault_page = fault_page;
      gen.generate_ops(harts[h].ops);
      harts[h].gen      = gen;
      harts[h].rob.ops  = harts[h].ops;
      harts[h].rob.gen  = gen;

      for (int l = 0; l < shared_area.lines; l++)
        if ($urandom_range(99) < harts[h].cfg.l1_warm_pct)
          harts[h].l1d.warm(board.paddr_of(shared_area.line_address(l)));
      for (int l = 0; l < private_area[h].lines; l++)
        if ($urandom_range(99) < harts[h].cfg.l1_warm_pct)
          harts[h].l1d.warm(board.paddr_of(private_area[h].line_address(l)));
    end
  endfunction

  // ==========================================================================
  // Cycle loop for both harts
  // ==========================================================================
  // Every hart's line writes are answered first, so that the invalidations
  // they cause take the event port ahead of random ones, then agents act,
  // then fills, random invalidations and read answers follow. A hart in reset
  // loses everything in flight in its models, while its L1D keeps taking the
  // invalidations that the other hart's writes cause.
  task clock_models();
    bit reset_before[HARTS];
    bit in_reset[HARTS];
    bit was_reset[HARTS];
    bit written;
    for (int h = 0; h < HARTS; h++) begin
      reset_before[h] = 1'b1;
      vifs[h].rst     = 1'b1;
    end
    forever begin
      @(posedge vifs[0].clk);
      #1;
      cycle++;
      for (int h = 0; h < HARTS; h++) harts[h].cycle = cycle;

      for (int h = 0; h < HARTS; h++) begin
        in_reset[h]  = reset_left[h] > 0;
        was_reset[h] = vifs[h].rst;
        if (in_reset[h]) begin
          reset_left[h]--;
          if (!vifs[h].rst) begin
            written = cut_head(h);
            board.lost(h, cycle);
            harts[h].rob.reset();

            // A performed SC or AMO is not fetched again
            if (written) harts[h].rob.next_op++;
          end
          watches[h].reset();
          vifs[h].rst = 1'b1;
          harts[h].tlb.reset();
          harts[h].l1d.reset();
          harts[h].golden.mem.copy(coherence.mem);
          harts[h].golden.reserved = 1'b0;
          harts[h].tlb.drive_noise();
          harts[h].rob.drive_idle();
          harts[h].rob.drive_noise();
          harts[h].apb.drive_noise();
        end else if (vifs[h].rst) begin
          if (harts[h].l1d.locked)
            nb_tb_fail($sformatf("testbench: hart %0d L1D model keeps line %h locked through the reset",
                                 h, harts[h].l1d.locked_line));
          vifs[h].rst = 1'b0;
          harts[h].tlb.drive_idle();
          harts[h].l1d.drive_idle();
          harts[h].rob.drive_idle();
          harts[h].apb.drive_idle();
          ->reset_released[h];
        end
      end

      for (int h = 0; h < HARTS; h++) begin
        harts[h].l1d.begin_cycle(cycle);
        if (in_reset[h]) harts[h].l1d.drive_noise();
        else harts[h].tlb.drive(cycle);
      end
      for (int h = 0; h < HARTS; h++) if (!in_reset[h]) harts[h].l1d.write_response(cycle);
      foreach (agents[a]) agents[a].step(cycle);
      for (int h = 0; h < HARTS; h++) begin
        harts[h].l1d.events(cycle);
        if (in_reset[h]) continue;
        harts[h].l1d.read_response(cycle);
        if (traffic && !paused[h]) harts[h].rob.drive(cycle);
        else harts[h].rob.drive_idle();
      end

      @(negedge vifs[0].clk);
      for (int h = 0; h < HARTS; h++) begin
        virtual nb_lsu_if vif;
        nb_tb_env         env;
        vif = vifs[h];
        env = harts[h];
        // Outputs are registered, so they are checked from the second cycle of a reset, while
        // the models take no request from the first
        if (in_reset[h] && was_reset[h] || reset_before[h]) env.check_reset_outputs();
        reset_before[h] = in_reset[h];
        if (in_reset[h]) continue;
        env.tlb.sample();
        env.l1d.sample(cycle);
        if (traffic && !paused[h]) begin
          env.rob.sample(cycle);
          env.check_hold(cycle);
        end
        watches[h].sample(cycle);
        if (vif.m_l1wr_req_valid || vif.m_l1rp_req_valid || vif.m_l1ld0_req_valid ||
            vif.m_l1ld1_req_valid || vif.m_late_valid)
          last_activity = cycle;
        if (traffic && !paused[h] && !env.rob.finished() && cycle - env.rob.last_commit > WATCHDOG) begin
          nb_tb_summary();
          $fatal(1, "watchdog: hart %0d made no commit for %0d cycles, oldest %s, cready LQ %0d SQ %0d",
                 h, WATCHDOG, env.rob.window.size() > 0 ? env.rob.state_of(env.rob.window[0]) : "none",
                 vif.m_cready_lq, vif.m_cready_sq);
        end
      end
    end
  endtask

  // Both harts together
  task reset_for(int cycles);
    for (int h = 0; h < HARTS; h++) reset_left[h] = cycles;
    fork
      @reset_released[0];
      @reset_released[1];
    join
  endtask

  // ==========================================================================
  // Head op cut by a reset
  // ==========================================================================
  // The op is counted by kind and by how far its port watch saw it get. An SC or AMO whose
  // unlocking write was done joins the history and is not fetched again. A device read of an
  // IO load is lost with the load, which then takes the device's next value.
  function bit cut_head(int hart);
    nb_tb_head_watch   watch;
    nb_tb_head_state_e state;
    nb_tb_op           op;
    bit [63:0]         old_value;
    bit [63:0]         expected;
    int                served;

    watch = watches[hart];
    state = watch.state();
    if (watch.lock_held) lock_resets++;
    if (state == NB_HEAD_NONE) return 1'b0;
    op = watch.inst.op;
    if (!kind_resets.exists(watch.kind_name())) kind_resets[watch.kind_name()] = 0;
    if (!state_resets.exists(state)) state_resets[state] = 0;
    kind_resets[watch.kind_name()]++;
    state_resets[state]++;
    $display("reset of hart %0d in cycle %0d cuts %s tag %h, %s", hart, cycle, op.describe(),
             watch.inst.tag, nb_tb_head_watch::state_name(state));

    // Every head op but FENCE.TSO starts only once the store buffer is empty
    if (watch.started() && board.pending.exists(hart) && board.pending[hart].size() > 0)
      nb_tb_fail($sformatf("hart %0d: %s reached the L1D while %0d committed store parts were not written",
                           hart, op.describe(), board.pending[hart].size()));

    served = harts[hart].l1d.device.served_address.size();
    if (op.io && served != int'(watch.device_read))
      nb_tb_fail($sformatf("testbench: hart %0d device model holds %0d reads, the port showed %0d",
                           hart, served, watch.device_read));
    if (!watch.write_done) return 1'b0;

    if (!written_resets.exists(watch.kind_name())) written_resets[watch.kind_name()] = 0;
    written_resets[watch.kind_name()]++;
    board.cut(hart, watch, old_value);
    if (op.kind == `NB_OP_AMO && !op.shared) begin
      expected = harts[hart].golden.load(op);
      if (old_value != expected)
        nb_tb_fail($sformatf("hart %0d: %s read %h, expected %h", hart, op.describe(), old_value,
                             expected));
    end
    return 1'b1;
  endfunction

  function int started_cuts();
    int count;
    count = 0;
    foreach (state_resets[s]) if (s > NB_HEAD_WAITING) count += state_resets[s];
    return count;
  endfunction

  // A head op of a kind drawn at random is awaited in one of its states, and the reset follows
  // at once or a few cycles later, so that resets land between the requests and answers of head
  // ops of every kind
  task aim_at_head(int hart, bit at_once);
    string             kind;
    nb_tb_head_state_e states[$];
    nb_tb_head_state_e target;
    longint            give_up;
    case ($urandom_range(3))
      0: kind = "LR";
      1: kind = "SC";
      2: kind = "AMO";
      default: kind = "IO";
    endcase
    if (kind != "SC") states.push_back(NB_HEAD_READ_SENT);
    if (kind == "LR" || kind == "AMO") states.push_back(NB_HEAD_LOCKED);
    if (kind == "IO") states.push_back(NB_HEAD_DEVICE_READ);
    if (kind == "SC" || kind == "AMO") begin
      states.push_back(NB_HEAD_WRITE_SENT);
      states.push_back(NB_HEAD_WRITE_DONE);
    end
    states.push_back(NB_HEAD_LATE);
    target  = states[$urandom_range(states.size() - 1)];
    give_up = cycle + HEAD_WAIT_MAX;
    while (!all_finished() && cycle < give_up &&
           !(watches[hart].kind_name() == kind && watches[hart].state() == target))
      @(posedge vifs[0].clk);
    if (!at_once && $urandom_range(3) == 0)
      repeat ($urandom_range(HEAD_DELAY_MAX, 1)) @(posedge vifs[0].clk);
  endtask

  // One hart alone, then an APB access in its first cycle out of reset
  task reset_hart(int hart, int cycles);
    paused[hart]     = 1'b1;
    reset_left[hart] = cycles;
    @reset_released[hart];
    harts[hart].configure(1'b1);
    harts[hart].rob.last_commit = cycle;
    resets[hart]++;
    paused[hart] = 1'b0;
  endtask

  // Resets in mid-traffic, of both harts together or of one while the other runs on
  task reset_traffic(bit one_hart);
    longint at;
    int     hart;
    for (int r = 0; r < RESETS; r++) begin
      at = cycle + $urandom_range(RESET_GAP_MAX, RESET_GAP_MIN);
      while (cycle < at && !all_finished()) @(posedge vifs[0].clk);
      hart = $urandom_range(HARTS - 1);

      // The last reset always aims when no earlier one cut a head op in progress
      if (r == RESETS - 1 && started_cuts() == 0) aim_at_head(hart, 1'b1);
      else if ($urandom_range(3) > 0) aim_at_head(hart, 1'b0);
      if (all_finished()) break;
      if (one_hart) begin
        $display("reset of hart %0d at cycle %0d with %0d ops in flight, hart %0d runs on", hart,
                 cycle, harts[hart].rob.window.size(), 1 - hart);
        reset_hart(hart, 1 + $urandom_range(6));
      end else begin
        $display("reset of both harts at cycle %0d with %0d and %0d ops in flight", cycle,
                 harts[0].rob.window.size(), harts[1].rob.window.size());
        fork
          reset_hart(0, 1 + $urandom_range(6));
          reset_hart(1, 1 + $urandom_range(6));
        join
      end
    end
  endtask

  // Address check turned over on both harts in the same cycle
  task toggle_achk();
    while (traffic && !all_finished()) begin
      repeat (harts[0].cfg.achk_toggle) @(posedge vifs[0].clk);
      if (!traffic || all_finished()) break;
      for (int h = 0; h < HARTS; h++) harts[h].cfg.achk = !harts[h].cfg.achk;
      fork
        harts[0].apb.write(nb_tb_apb::REG_FILTER, harts[0].cfg.filter_word());
        harts[1].apb.write(nb_tb_apb::REG_FILTER, harts[1].cfg.filter_word());
      join
      nb_tb_rates::achk_writes++;
    end
  endtask

  function bit all_finished();
    for (int h = 0; h < HARTS; h++) if (!harts[h].rob.finished()) return 1'b0;
    foreach (agents[a]) if (!agents[a].done()) return 1'b0;
    return 1'b1;
  endfunction

  task wait_quiet();
    longint finished_at;
    while (!all_finished()) @(posedge vifs[0].clk);
    finished_at = cycle;
    while (!(harts[0].l1d.idle() && harts[1].l1d.idle() && cycle - last_activity > QUIET)) begin
      @(posedge vifs[0].clk);
      if (cycle - finished_at > WATCHDOG) begin
        nb_tb_summary();
        $fatal(1, "watchdog: the LSUs are still active %0d cycles after the last commit", WATCHDOG);
      end
    end
  endtask

  // ==========================================================================
  // Checks and statistics
  // ==========================================================================
  // Private bytes must match each hart's own reference
  function void check_private_memory();
    int errors;
    for (int h = 0; h < HARTS; h++) begin
      nb_tb_mem expected;
      expected = harts[h].golden.mem;
      errors   = 0;
      foreach (expected.image[a]) begin
        if (!private_line[h].exists(a[`NB_PA_W-1:6])) continue;
        if (coherence.mem.read(a) != harts[h].golden.mem.read(a)) begin
          if (errors < 8)
            $display("memory: hart %0d private byte at PA %h is %h, expected %h", h, a,
                     coherence.mem.read(a), harts[h].golden.mem.read(a));
          errors++;
        end
      end
      if (errors > 0) nb_tb_fail($sformatf("%0d private bytes of hart %0d differ after the drain",
                                           errors, h));
    end
  endfunction

  // Resets that cut a head op, by kind and by state, and the ops kept for their write
  function void report_head_resets();
    string kinds[4];
    string text;
    kinds = '{"LR", "SC", "AMO", "IO"};
    text  = "";
    foreach (kinds[k])
      text = {text, $sformatf("%s%s %0d", nb_tb_pick(k == 0, "", ", "), kinds[k],
                              kind_resets.exists(kinds[k]) ? kind_resets[kinds[k]] : 0)};
    $display("stats: resets during a head op: %s", text);
    text = "";
    for (int s = NB_HEAD_WAITING; s <= NB_HEAD_LATE; s++) begin
      nb_tb_head_state_e state;
      state = nb_tb_head_state_e'(s);
      text  = {text, $sformatf("%s%s %0d", nb_tb_pick(s == NB_HEAD_WAITING, "", ", "),
                               nb_tb_head_watch::state_name(state),
                               state_resets.exists(state) ? state_resets[state] : 0)};
    end
    $display("stats: head ops cut by state: %s", text);
    $display("stats: head ops cut after their line write was done: SC %0d, AMO %0d",
             written_resets.exists("SC") ? written_resets["SC"] : 0,
             written_resets.exists("AMO") ? written_resets["AMO"] : 0);
    $display("stats: resets while the L1D held a lock for the hart: %0d", lock_resets);
    if (started_cuts() == 0)
      nb_tb_fail("no reset landed while an LR, SC, AMO or IO load was in progress at the head");
  endfunction

  task report();
    longint unsigned loads[HARTS];
    longint unsigned replays[HARTS];
    longint unsigned total_loads;
    longint unsigned total_replays;
    longint unsigned total[`NB_NUM_CNT];
    longint unsigned value;

    $display("stats: %0d invalidations between harts, %0d agent stores, %0d writes waiting for an unlock",
             coherence.invalidations, coherence.agent_stores, coherence.permission_waits);
    for (int h = 0; h < HARTS; h++) begin
      $display("stats: hart %0d", h);
      harts[h].report();
      $display("checked %0d committed private loads of hart %0d against its reference",
               harts[h].rob.checked_loads, h);
    end

    if (resets[0] + resets[1] > 0)
      $display("stats: resets of hart 0 %0d, hart 1 %0d, losing %0d committed store parts and %0d loads that read them",
               resets[0], resets[1], board.lost_stores, board.lost_loads);
    if (test == "mp_reset" || test == "mp_reset_one") report_head_resets();
    if (test != "mp_target") return;
    total_loads   = 0;
    total_replays = 0;
    for (int h = 0; h < HARTS; h++) begin
      for (int i = 0; i < `NB_NUM_CNT; i++) begin
        harts[h].apb.read_counter(i, value);
        total[i] = (h == 0) ? value : total[i] + value;
      end
      harts[h].apb.read_counter(`NB_CNT_LD_COMMIT, loads[h]);
      harts[h].apb.read_counter(`NB_CNT_REPLAY, replays[h]);
      total_loads   += loads[h];
      total_replays += replays[h];
      if (loads[h] > 0)
        $display("target: hart %0d replays %0d.%0d%% of %0d committed loads", h,
                 replays[h] * 100 / loads[h], (replays[h] * 1000 / loads[h]) % 10, loads[h]);
      $display("issue: hart %0d, %0d load issues, %0d ahead of an older store address (%0d with its address operand not ready, %0d waiting for the store-address port)",
               h, harts[h].rob.loads_issued, harts[h].rob.ahead_operand + harts[h].rob.ahead_port,
               harts[h].rob.ahead_operand, harts[h].rob.ahead_port);
    end
    nb_tb_rates::print_causes("target", total, harts[0].cfg.achk);
    if (total_loads == 0) nb_tb_fail("target: no committed loads");
    else begin
      $display("target: replays %0d.%0d%% of committed loads, limit %0d%%",
               total_replays * 100 / total_loads, (total_replays * 1000 / total_loads) % 10,
               TARGET_REPLAY_PCT);
      if (total_replays * 100 > TARGET_REPLAY_PCT * total_loads)
        nb_tb_fail($sformatf("target: %0d replays of %0d committed loads is above %0d%%",
                             total_replays, total_loads, TARGET_REPLAY_PCT));
    end
  endtask

  // ==========================================================================
  // Test body
  // ==========================================================================
  task run(string name);
    test = name;
    configure_harts();
    if (litmus_test()) begin
      nb_tb_litmus_sink sink;
      sink = new(pagemap, coherence.mem);
      build_harts(sink);
    end else build_random();

    fork
      clock_models();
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
    if (harts[0].cfg.achk_toggle > 0 && !litmus_test())
      fork
        toggle_achk();
      join_none

    if (litmus_test()) run_litmus();
    else begin
      if (test == "mp_reset" || test == "mp_reset_one") reset_traffic(test == "mp_reset_one");
      wait_quiet();
      traffic = 1'b0;
      check_private_memory();
      if (!board.check(mode, test)) nb_tb_fail("the committed history of both harts is illegal in the mode");
    end
    traffic = 1'b0;
    report();

    if (nb_tb_errors > 0) begin
      nb_tb_summary();
      $fatal(1, "FAIL %s with %0d errors", test, nb_tb_errors);
    end
    $display("PASS %s", test);
    $finish;
  endtask

  // ==========================================================================
  // Litmus runs
  // ==========================================================================
  static function string shape_name(string text);
    case (text)
      "mp":    return "MP";
      "sb":    return "SB";
      "lb":    return "LB";
      "corr":  return "CoRR";
      "2+2w":  return "2+2W";
      "iriw":  return "IRIW";
      default: return "";
    endcase
  endfunction

  function nb_tb_op litmus_op(int hart, nb_tb_litmus_op code, bit [63:0] vaddr, int index);
    nb_tb_op op;
    op           = new();
    op.index     = index;
    op.size      = `NB_SZ_DOUBLE;
    op.is_signed = 1'b0;
    op.shared    = 1'b1;
    op.offset    = 64'($urandom_range(255));
    op.base      = vaddr - op.offset;
    op.pc        = 64'h8000_0000 + 64'(hart) * 64'h1_0000 + 64'(4 * index);
    case (code == null ? NB_GRAPH_FENCE : code.kind)
      NB_GRAPH_LOAD:  op.kind = `NB_OP_LOAD;
      NB_GRAPH_STORE: begin
        op.kind = `NB_OP_STORE;
        op.data = code.value;
      end
      default: begin
        op.kind = `NB_OP_FENCE;
        op.func = (code == null) ? 8'h33 : {code.pred, code.succ};
      end
    endcase
    return op;
  endfunction

  task run_litmus();
    string       text;
    string       shape;
    int          iterations;
    int          fences;
    nb_tb_litmus variants[2];
    bit          filters_used[int];
    string       used_text;

    if (!$value$plusargs("LITMUS=%s", text)) text = test.substr(7, test.len() - 1);

    // A shape named with _readers or _writers puts its agents on those threads only
    if (!$value$plusargs("AGENTS=%s", agent_threads)) agent_threads = "";
    for (int k = 0; k < 2; k++) begin
      string suffix;
      suffix = (k == 0) ? "_readers" : "_writers";
      if (text.len() > suffix.len() && text.substr(text.len() - suffix.len(), text.len() - 1) == suffix) begin
        agent_threads = suffix.substr(1, suffix.len() - 1);
        text          = text.substr(0, text.len() - suffix.len() - 1);
      end
    end
    shape = shape_name(text.tolower());
    if (shape == "") $fatal(1, "unknown litmus shape %s", text);
    if (!$value$plusargs("ITER=%d", iterations)) iterations = LITMUS_RUNS;
    if (!$value$plusargs("FENCES=%d", fences)) fences = 2;
    filters_used[filter] = 1'b1;
    used_text   = "";
    variants[0] = new(shape, 1'b0);
    variants[1] = new(shape, 1'b1);
    variants[0].print_code();
    variants[1].print_code();
    $display("litmus: %0d runs, fences %s", iterations,
             fences == 0 ? "never" : (fences == 1 ? "always" : "in half the runs"));

    // Without a filter given, another one is drawn now and then, which takes effect at once
    for (int run = 0; run < iterations; run++) begin
      if (run > 0 && run % FILTER_PERIOD == 0 && !$test$plusargs("FILTER=")) begin
        filter = filter + 2'($urandom_range(3, 1));
        if (harts[0].cfg.achk_toggle > 0) begin
          for (int h = 0; h < HARTS; h++) harts[h].cfg.achk = !harts[h].cfg.achk;
          nb_tb_rates::achk_writes++;
        end
        for (int h = 0; h < HARTS; h++)
          harts[h].apb.write(nb_tb_apb::REG_FILTER, {29'h0, harts[h].cfg.achk, filter});
        filters_used[filter] = 1'b1;
      end
      run_litmus_once(run, variants[(fences == 2) ? $urandom_range(1) : fences]);
    end
    foreach (filters_used[f]) used_text = {used_text, $sformatf(" %0d", f)};
    $display("litmus: filters used%s", used_text);
    if (variants[0].threads > HARTS)
      $display("litmus: agents read in %0d runs and write in %0d runs", agent_reader_runs,
               iterations - agent_reader_runs);

    for (int v = 0; v < 2; v++) begin
      if (variants[v].runs == 0) continue;
      variants[v].print(graph_mode());
      if (variants[v].forbidden_runs(graph_mode()) > 0)
        nb_tb_fail($sformatf("litmus %s: %0d runs with an outcome the mode forbids",
                             variants[v].name, variants[v].forbidden_runs(graph_mode())));
      if (variants[v].mismatches > 0)
        nb_tb_fail($sformatf("litmus %s: graph and hand table disagree on %0d outcomes",
                             variants[v].name, variants[v].mismatches));
    end
  endtask

  // One run of the shape on fresh lines, with fresh timing
  task run_litmus_once(int run, nb_tb_litmus shape);
    nb_tb_litmus_sink  sink;
    nb_tb_litmus_op    thread[$];
    bit [63:0]         location_va[$];
    bit [`NB_PA_W-1:0] location_pa[$];
    bit [`NB_PA_W-1:0] where[$];
    bit [63:0]         page;
    int                line;
    nb_tb_op           pending[HARTS][$];
    longint            start_at[HARTS];
    int                load_index[HARTS][$];
    int                load_register[HARTS][$];
    bit [63:0]         loaded[];
    bit [63:0]         final_values[];
    int                hart;
    int                agent;
    string             outcome;
    longint            started;
    int                extra;
    bit                agent_readers;

    $cast(sink, board);

    // Fresh lines, each location a doubleword on a line of its own, zero at the start. A page
    // serves until half its lines are used, so that few runs start with a DTLB walk.
    if (run == 0 || litmus_line_used.num() + shape.locations > LINES_PER_PAGE / 2) begin
      litmus_page = (run == 0) ? LITMUS_VA : litmus_page + 64'h1000;
      pagemap.map(litmus_page[63:12], fresh_ppn(), 1'b0, `NB_TLB_OK);
      litmus_line_used.delete();
    end
    page = litmus_page;
    for (int l = 0; l < shape.locations; l++) begin
      do line = $urandom_range(LINES_PER_PAGE - 1); while (litmus_line_used.exists(line));
      litmus_line_used[line] = 1'b1;
      location_va.push_back(page + 64'(64 * line + 8 * $urandom_range(7)));
      location_pa.push_back(board.paddr_of(location_va[l]));
      for (int i = 0; i < 8; i++) coherence.mem.write(location_pa[l] + i, 8'h00);
    end

    // Residency and timing for this run
    for (int h = 0; h < HARTS; h++) begin
      nb_tb_cfg cfg;
      cfg                   = harts[h].cfg;
      cfg.issue_delay_max   = $urandom_range(6);
      cfg.issue_idle_pct    = $urandom_range(30);
      cfg.commit_idle_pct   = $urandom_range(30);
      cfg.alloc_idle_pct    = $urandom_range(30);
      cfg.flush_per_mille   = $urandom_range(3) == 0 ? $urandom_range(30) : 0;
      cfg.l1_fill_delay_max = $urandom_range(20, 2);
      cfg.l1_inv_per_mille  = $urandom_range(1) ? $urandom_range(100) : 0;
      cfg.l1_retry_pct      = $urandom_range(3) == 0 ? $urandom_range(5) : 0;
      foreach (location_pa[l]) if ($urandom_range(1)) harts[h].l1d.warm(location_pa[l]);
    end

    // Threads to harts, or to agents where the shape has more threads than harts. The agents
    // take the first threads (the writers of IRIW) or the last ones (its readers).
    agents.delete();
    hart  = 0;
    extra = (shape.threads > HARTS) ? shape.threads - HARTS : 0;
    agent_readers = (agent_threads == "readers") || (agent_threads != "writers" && $urandom_range(1));
    if (extra > 0 && agent_readers) agent_reader_runs++;
    for (int t = 0; t < shape.threads; t++) begin
      shape.thread_ops(t, thread);
      if (extra > 0 && (agent_readers ? t >= shape.threads - extra : t < extra)) begin
        nb_tb_agent worker;
        worker = new(coherence);
        where.delete();
        foreach (thread[i]) where.push_back(thread[i].kind == NB_GRAPH_FENCE ? '0 :
                                            location_pa[thread[i].location]);
        // Agents need no allocation or issue, so they may start later than the harts
        worker.load_program(thread, where,
                            cycle + 1 + $urandom_range(LITMUS_SKEW_MAX + AGENT_LATE_MAX),
                            AGENT_DELAY_MAX);
        agents.push_back(worker);
        continue;
      end
      pending[hart].delete();
      foreach (thread[i]) begin
        int index;
        index = harts[hart].rob.ops.size() + pending[hart].size();
        if (thread[i].kind == NB_GRAPH_LOAD) begin
          load_index[hart].push_back(index);
          load_register[hart].push_back(thread[i].register_index);
        end
        pending[hart].push_back(litmus_op(hart, thread[i],
                                          thread[i].kind == NB_GRAPH_FENCE ? '0 :
                                          location_va[thread[i].location], index));
      end
      // A closing fence waits for the store buffer, so memory is final once it commits
      pending[hart].push_back(litmus_op(hart, null, '0,
                                        harts[hart].rob.ops.size() + pending[hart].size()));
      start_at[hart] = cycle + $urandom_range(LITMUS_SKEW_MAX);
      hart++;
    end

    // Release each thread at its start cycle and wait for all to finish
    started = cycle;
    forever begin
      for (int h = 0; h < hart; h++)
        if (pending[h].size() > 0 && cycle >= start_at[h]) begin
          while (pending[h].size() > 0) harts[h].rob.ops.push_back(pending[h].pop_front());
          harts[h].rob.last_commit = cycle;
        end
      if (pending[0].size() == 0 && pending[1].size() == 0 && all_finished()) break;
      if (cycle - started > WATCHDOG) begin
        nb_tb_summary();
        $fatal(1, "watchdog: litmus run %0d did not finish in %0d cycles", run, WATCHDOG);
      end
      @(posedge vifs[0].clk);
    end

    loaded = new[shape.registers];
    for (int h = 0; h < hart; h++)
      for (int i = 0; i < load_index[h].size(); i++) loaded[load_register[h][i]] = sink.value_of[h][load_index[h][i]];
    foreach (agents[a]) begin
      nb_tb_agent worker;
      worker = agents[a];
      foreach (worker.loaded[r]) loaded[r] = worker.loaded[r];
    end
    final_values = new[shape.locations];
    foreach (location_pa[l]) final_values[l] = coherence.agent_load(location_pa[l], 8);
    agents.delete();

    outcome = shape.record(loaded, final_values);
    if (!shape.allowed_in(outcome, graph_mode()))
      nb_tb_fail($sformatf("litmus %s run %0d: outcome %s is forbidden in %s", shape.name, run,
                           outcome, nb_tb_graph::mode_name(graph_mode())));
  endtask

endclass
