// ============================================================================
// nb_tb_env.svh : models, cycle loop, tests and statistics
// ============================================================================

typedef class nb_tb_rates;

class nb_tb_env;

  localparam longint WATCHDOG   = 20000;
  localparam longint QUIET      = 300;

  virtual nb_lsu_if vif;
  nb_tb_cfg         cfg;
  nb_tb_gen         gen;
  nb_tb_op          ops[$];
  nb_tb_ref         golden;
  nb_tb_tlb         tlb;
  nb_tb_l1d         l1d;
  nb_tb_rob         rob;
  nb_tb_apb         apb;
  nb_tb_squash_hold hold;

  longint           cycle;
  longint           last_activity;
  bit               traffic;
  int               reset_request;
  event             reset_released;

  function new(virtual nb_lsu_if vif);
    this.vif = vif;
    cfg      = new();
    apb      = new(vif);
    cycle    = 0;
  endfunction

  function void build(string test);
    bit [`NB_PA_W-1:0] paddr;
    if (!cfg.pick(test)) $fatal(1, "unknown or unsatisfiable test %s", test);
    cfg.override();
    cfg.print();

    gen     = new(cfg);
    gen.build(ops);
    golden  = new(gen.pagemap);
    tlb     = new(vif, cfg, gen.pagemap);
    l1d     = new(vif, cfg);
    golden.device = l1d.device;
    rob     = new(vif, cfg, golden);
    rob.ops = ops;
    rob.gen = gen;

    foreach (gen.pool[i])
      if ($urandom_range(99) < cfg.l1_warm_pct) begin
        paddr = golden.paddr_of(gen.pool[i]);
        l1d.warm(paddr);
      end
  endfunction

  // ------------------------------------------------------------------------
  // Reset behaviour seen at the ports
  // ------------------------------------------------------------------------
  // Unknown values fail as well, so the check also holds from a random start
  function void check_reset_outputs();
    if ({vif.s_ld0_ready, vif.s_ld1_ready, vif.s_sta_ready, vif.s_std_ready} !== '0)
      nb_tb_fail("a ready output is not low during reset");
    if ({vif.s_alloc_lq_free, vif.s_alloc_sq_free} !== '0)
      nb_tb_fail("free counts are not zero during reset");
    if ({vif.m_cready_lq, vif.m_cready_sq} !== '0)
      nb_tb_fail("commit-ready counts are not zero during reset");
    if ({vif.m_tlb0_req_valid, vif.m_tlb1_req_valid, vif.m_tlb2_req_valid, vif.m_l1ld0_req_valid,
         vif.m_l1ld1_req_valid, vif.m_l1rp_req_valid, vif.m_l1wr_req_valid} !== '0)
      nb_tb_fail("a request is not idle during reset");
    if ({vif.m_ld0_wb_valid, vif.m_ld1_wb_valid, vif.m_ld0_cancel, vif.m_ld1_cancel,
         vif.m_ld0_wake_valid, vif.m_ld1_wake_valid, vif.m_late_valid, vif.m_squash_valid,
         vif.m_fault_valid} !== '0)
      nb_tb_fail("a result port is not idle during reset");
    if (vif.rst && vif.s_apb_pready !== 1'b0) nb_tb_fail("APB pready is not low during reset");
  endfunction

  // ------------------------------------------------------------------------
  // Cycle loop, runs from time zero
  // ------------------------------------------------------------------------
  // Inputs are driven just after the clock edge and outputs are sampled at the
  // falling edge, because some outputs follow inputs of the same cycle.
  task clock_models();
    bit reset_before;
    reset_before = 1'b1;
    vif.rst = 1'b1;
    forever begin
      @(posedge vif.clk);
      #1;
      cycle++;

      if (reset_request > 0) begin
        reset_request--;
        vif.rst = 1'b1;
        tlb.reset();
        l1d.reset();
        rob.reset();
        golden.mem.copy(l1d.mem);
        tlb.drive_noise();
        l1d.drive_noise();
        rob.drive_idle();
        rob.drive_noise();
        apb.drive_noise();
        @(negedge vif.clk);
        if (reset_before) check_reset_outputs();
        reset_before = 1'b1;
        continue;
      end
      if (vif.rst) begin
        vif.rst = 1'b0;
        tlb.drive_idle();
        l1d.drive_idle();
        rob.drive_idle();
        apb.drive_idle();
        ->reset_released;
      end

      tlb.drive(cycle);
      l1d.drive(cycle);
      if (traffic) rob.drive(cycle);
      else rob.drive_idle();

      @(negedge vif.clk);
      if (reset_before) check_reset_outputs();
      reset_before = 1'b0;
      tlb.sample();
      l1d.sample(cycle);
      if (traffic) begin
        rob.sample(cycle);
        check_hold(cycle);
      end
      if (vif.m_l1wr_req_valid || vif.m_l1rp_req_valid || vif.m_l1ld0_req_valid ||
          vif.m_l1ld1_req_valid || vif.m_late_valid)
        last_activity = cycle;
      if (traffic && !rob.finished() && cycle - rob.last_commit > WATCHDOG) begin
        nb_tb_summary();
        $fatal(1, "watchdog: no commit for %0d cycles, oldest %s, cready LQ %0d SQ %0d", WATCHDOG,
               rob.window.size() > 0 ? rob.state_of(rob.window[0]) : "none", vif.m_cready_lq,
               vif.m_cready_sq);
      end
    end
  endtask

  // One hold check per ROB model, made when the model is first seen
  function void check_hold(longint cycle);
    if (hold == null || hold.rob != rob) hold = new(vif, rob);
    hold.sample(cycle);
  endfunction

  task reset_for(int cycles);
    reset_request = cycles;
    @reset_released;
  endtask

  // ------------------------------------------------------------------------
  // Mode and filter, then wait until the mode is in force
  // ------------------------------------------------------------------------
  task configure(bit now);
    bit [31:0] value;
    apb.read(nb_tb_apb::REG_MODE, value, now);
    if (value != 32'h0) nb_tb_fail($sformatf("MODE reads %h after reset", value));
    apb.read(nb_tb_apb::REG_ID, value);
    if (value != nb_tb_apb::ID_VALUE) nb_tb_fail($sformatf("ID reads %h", value));
    apb.write(nb_tb_apb::REG_MODE, {31'h0, cfg.mode});
    apb.write(nb_tb_apb::REG_FILTER, cfg.filter_word());
    for (int i = 0; i < 100; i++) begin
      apb.read(nb_tb_apb::REG_MODE, value);
      if (value[nb_tb_apb::MODE_ACTIVE] == cfg.mode && !value[nb_tb_apb::MODE_PENDING]) break;
      if (i == 99) nb_tb_fail($sformatf("the mode never took effect, MODE reads %h", value));
    end
  endtask

  // Address check turned over now and then while traffic runs
  task toggle_achk();
    while (traffic && !rob.finished()) begin
      repeat (cfg.achk_toggle) @(posedge vif.clk);
      if (!traffic || rob.finished()) break;
      cfg.achk = !cfg.achk;
      apb.write(nb_tb_apb::REG_FILTER, cfg.filter_word());
      nb_tb_rates::achk_writes++;
    end
  endtask

  task wait_quiet();
    longint finished_at;
    while (!rob.finished()) @(posedge vif.clk);
    finished_at = cycle;
    while (!(l1d.idle() && cycle - last_activity > QUIET)) begin
      @(posedge vif.clk);
      if (cycle - finished_at > WATCHDOG) begin
        nb_tb_summary();
        $fatal(1, "watchdog: the LSU is still active %0d cycles after the last commit", WATCHDOG);
      end
    end
  endtask

  // ------------------------------------------------------------------------
  // Statistics from the counters
  // ------------------------------------------------------------------------
  task report();
    longint unsigned count[`NB_NUM_CNT];
    string           names[`NB_NUM_CNT];
    longint unsigned loads;

    names[`NB_CNT_LD_COMMIT]      = "committed loads";
    names[`NB_CNT_REPLAY]         = "replays";
    names[`NB_CNT_SQUASH_UNRES]   = "squashes, unresolved store";
    names[`NB_CNT_SQUASH_EPOCH]   = "squashes, epoch";
    names[`NB_CNT_SQUASH_BOTH]    = "squashes, both";
    names[`NB_CNT_SQUASH_OTHER]   = "squashes, other";
    names[`NB_CNT_FWD_SQ]         = "forwarding hits, SQ";
    names[`NB_CNT_FWD_SB]         = "forwarding hits, SB";
    names[`NB_CNT_STALL_LQ_FULL]  = "stall cycles, LQ full";
    names[`NB_CNT_STALL_SQ_FULL]  = "stall cycles, SQ full";
    names[`NB_CNT_STALL_SB_FULL]  = "stall cycles, SB full";
    names[`NB_CNT_STALL_WAIT_ST]  = "stall cycles, wait on store";
    names[`NB_CNT_STALL_PRED]     = "stall cycles, predicted wait";
    names[`NB_CNT_STALL_L1_RETRY] = "stall cycles, L1D retry";
    names[`NB_CNT_STALL_L1_MISS]  = "stall cycles, L1D miss";
    names[`NB_CNT_STALL_TLB_MISS] = "stall cycles, DTLB miss";
    names[`NB_CNT_PRED_CONFLICT]  = "predictor bank conflicts";
    names[`NB_CNT_REPLAY_UNRES]   = "replays, unresolved store";
    names[`NB_CNT_REPLAY_EPOCH]   = "replays, epoch";
    names[`NB_CNT_CHECK_SAVED]    = "replays removed by the check";

    for (int i = 0; i < `NB_NUM_CNT; i++) apb.read_counter(i, count[i]);
    loads = count[`NB_CNT_LD_COMMIT];
    $display("stats: %0d cycles, %0d ops allocated, %0d loads and %0d stores committed",
             cycle, rob.allocations, rob.committed_loads, rob.committed_stores);
    $display("stats: %0d fences and %0d atomics committed, %0d SC succeeded", rob.committed_fences,
             rob.committed_atomics, rob.successful_sc);
    $display("stats: %0d branch flushes (%0d after wrong paths), %0d squash flushes, %0d traps (%0d line-crossing)",
             rob.branch_flushes + rob.wrong_path_flushes, rob.wrong_path_flushes,
             rob.squash_flushes, rob.traps, rob.split_traps);
    $display("stats: %0d cancels, %0d late results", rob.cancels, rob.late_values);
    if (hold != null)
      $display("stats: %0d squash holds watched, %0d ended by a flush, %0d with no younger op left",
               hold.holds, hold.ended_by_flush, hold.ended_empty);
    $display("stats: L1D %0d load reads (%0d hits), %0d replay reads, %0d line writes, %0d refused",
             l1d.load_reads, l1d.load_hits, l1d.replay_reads, l1d.line_writes, l1d.refusals);
    $display("stats: L1D %0d invalidations, %0d fills; DTLB %0d requests, %0d misses, %0d walks, %0d faults",
             l1d.invalidations, l1d.fills, tlb.requests, tlb.misses, tlb.walks, tlb.faults);
    $display("stats: L1D %0d locks, %0d deferred invalidations (longest %0d cycles), %0d permission fills, %0d device reads",
             l1d.locks, l1d.deferrals, l1d.longest_deferral, l1d.permission_fills, l1d.device.reads);
    for (int i = 0; i < `NB_NUM_CNT; i++) begin
      string label;
      label = names[i];
      while (label.len() < 30) label = {label, " "};
      $display("counter: %s %0d", label, count[i]);
    end
    if (loads > 0)
      $display("stats: %0d.%0d replays per thousand committed loads",
               count[`NB_CNT_REPLAY] * 1000 / loads, (count[`NB_CNT_REPLAY] * 10000 / loads) % 10);
    nb_tb_rates::print_causes("stats", count, cfg.achk);
    // Whether a trapped load counts as committed is left open
    if (cfg.reset_count == 0 && loads != rob.committed_loads &&
        loads != rob.committed_loads + rob.load_traps)
      nb_tb_fail($sformatf("load commit counter reads %0d, the ROB committed %0d", loads,
                           rob.committed_loads));
  endtask

  // ------------------------------------------------------------------------
  // Test body
  // ------------------------------------------------------------------------
  task run(string test);
    int     errors;
    longint reset_at;

    build(test);
    fork
      clock_models();
    join_none

    reset_for(4 + $urandom_range(4));
    configure(1'b0);
    apb.write(nb_tb_apb::REG_CNT_CTRL, nb_tb_apb::CNT_CLEAR);
    rob.last_commit = cycle;
    traffic = 1'b1;
    if (cfg.achk_toggle > 0 && cfg.reset_count == 0)
      fork
        toggle_achk();
      join_none

    // Resets in mid-traffic, each followed by an access in its first free cycle
    for (int r = 0; r < cfg.reset_count; r++) begin
      reset_at = cycle + 200 + $urandom_range(1500);
      while (cycle < reset_at && !rob.finished()) @(posedge vif.clk);
      if (rob.finished()) break;
      $display("reset at cycle %0d with %0d ops in flight", cycle, rob.window.size());
      traffic = 1'b0;
      reset_for(1 + $urandom_range(6));
      configure(1'b1);
      rob.last_commit = cycle;
      traffic = 1'b1;
    end

    wait_quiet();
    traffic = 1'b0;
    errors = l1d.mem.compare(golden.mem, "memory");
    if (errors > 0) nb_tb_fail($sformatf("%0d memory bytes differ after the drain", errors));
    l1d.final_check();
    $display("checked %0d committed loads against the reference", rob.checked_loads);
    report();

    if (nb_tb_errors > 0) begin
      nb_tb_summary();
      $fatal(1, "FAIL %s with %0d errors", test, nb_tb_errors);
    end
    $display("PASS %s", test);
    $finish;
  endtask

endclass
