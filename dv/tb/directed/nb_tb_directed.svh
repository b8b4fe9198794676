// ============================================================================
// nb_tb_directed.svh : directed test environment and port monitors
// ============================================================================

// ----------------------------------------------------------------------------
// Line write seen on the L1D write port
// ----------------------------------------------------------------------------
class nb_tb_line_write;
  longint              cycle;
  bit [`NB_LINE_W-1:0] line;
  bit [511:0]          data;
  bit [63:0]           mask;
  bit                  uncached;
endclass

// ----------------------------------------------------------------------------
// Bytes of one committed store inside one line
// ----------------------------------------------------------------------------
class nb_tb_store_half;
  int                  index;
  bit [`NB_LINE_W-1:0] line;
  bit [511:0]          data;
  bit [63:0]           mask;
endclass

typedef class nb_tb_dr01;
typedef class nb_tb_dr02;
typedef class nb_tb_dr04;
typedef class nb_tb_dr07;
typedef class nb_tb_in_order;
typedef class nb_tb_dr14;
typedef class nb_tb_reset_first;
typedef class nb_tb_sr3;
typedef class nb_tb_sr5;
typedef class nb_tb_head_tests;
typedef class nb_tb_commit_tests;
typedef class nb_tb_target_tests;
typedef class nb_tb_achk_tests;
typedef class nb_tb_pred_tests;
typedef class nb_tb_io_atomic;
typedef class nb_tb_locked_inv;
typedef class nb_tb_permission_fill;
typedef class nb_tb_sr4;
typedef class nb_tb_order_tests;
typedef class nb_tb_relook_tests;

// ----------------------------------------------------------------------------
// Environment with exact issue timing, op groups and hooks
// ----------------------------------------------------------------------------
class nb_tb_directed extends nb_tb_env;

  localparam longint FAR        = 64'sh3FFF_FFFF_FFFF_FFFF;
  localparam int     GROUP_GAP  = 12;

  // Program, released to the ROB model one group at a time
  nb_tb_op          program_ops[$];
  int               group_first[$];
  int               group_last[$];
  int               group;
  longint           group_started;
  longint           group_limit;
  longint           gap_until;
  bit               groups_done;
  int               pause_at_group;
  bit               paused;
  bit               use_generator;

  // Issue schedule per op index
  longint           addr_at_of[int];
  longint           data_at_of[int];

  // What the ports showed, per op index
  longint           issued_at[int];
  bit [63:0]        data_sent[int];
  longint           data_sent_at[int];
  longint           line_requested[bit [`NB_LINE_W-1:0]];
  longint           committed_at[int];
  bit [63:0]        committed_value[int];
  nb_tb_inst        snapshot[$];

  // Line-write port
  nb_tb_line_write  write_requests[$];
  int               write_codes[4];
  bit               order_check;
  bit               order_strict;
  nb_tb_store_half  halves[$];

  // Head tag shown instead of the oldest memory op
  bit               fake_head_on;
  bit [7:0]         fake_head;

  // Remote store injected on the event port
  bit               remote_pending;
  bit [`NB_PA_W-1:0] remote_paddr;
  bit [63:0]        remote_data;
  int               remote_bytes;

  int               store_serial;
  int               line_cursor[int];
  bit [31:0]        counter_value[`NB_NUM_CNT];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    group          = -1;
    pause_at_group = -1;
    group_limit    = 3000;
    order_strict   = 1'b1;
    store_serial   = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  static function bit owns(string test);
    return test inside {"dr01_sb_refusal", "dr02_wake_race", "dr04_squash_commit",
                        "dr07_store_tlb", "dr09_same_cycle_resolve", "dr13_pair_complete",
                        "dr14_alloc_after_flush", "reset_first_cycle", "sr3_full_window",
                        "sr5_mode_change", "io_atomic", "l1d_locked_inv",
                        "l1d_permission_fill", "sr4_slow_device"} || nb_tb_target_tests::owns(test) ||
           nb_tb_commit_tests::owns(test) ||
           nb_tb_achk_tests::owns(test) || nb_tb_pred_tests::owns(test) ||
           nb_tb_head_tests::owns(test) || nb_tb_order_tests::owns(test) ||
           nb_tb_relook_tests::owns(test);
  endfunction

  static task start(virtual nb_lsu_if vif, string test);
    nb_tb_directed directed;
    if (nb_tb_target_tests::owns(test)) directed = nb_tb_target_tests::create(vif, test);
    else if (nb_tb_commit_tests::owns(test)) directed = nb_tb_commit_tests::create(vif, test);
    else if (nb_tb_achk_tests::owns(test)) directed = nb_tb_achk_tests::create(vif, test);
    else if (nb_tb_pred_tests::owns(test)) directed = nb_tb_pred_tests::create(vif, test);
    else if (nb_tb_head_tests::owns(test)) directed = nb_tb_head_tests::create(vif, test);
    else if (nb_tb_order_tests::owns(test)) directed = nb_tb_order_tests::create(vif, test);
    else if (nb_tb_relook_tests::owns(test)) directed = nb_tb_relook_tests::create(vif, test);
    else case (test)
      "dr01_sb_refusal":         begin nb_tb_dr01 t = new(vif); directed = t; end
      "dr02_wake_race":          begin nb_tb_dr02 t = new(vif); directed = t; end
      "dr04_squash_commit":      begin nb_tb_dr04 t = new(vif); directed = t; end
      "dr07_store_tlb":          begin nb_tb_dr07 t = new(vif); directed = t; end
      "dr09_same_cycle_resolve": begin nb_tb_in_order t = new(vif, 1'b0); directed = t; end
      "dr13_pair_complete":      begin nb_tb_in_order t = new(vif, 1'b1); directed = t; end
      "dr14_alloc_after_flush":  begin nb_tb_dr14 t = new(vif); directed = t; end
      "reset_first_cycle":       begin nb_tb_reset_first t = new(vif); directed = t; end
      "sr3_full_window":         begin nb_tb_sr3 t = new(vif); directed = t; end
      "io_atomic":               begin nb_tb_io_atomic t = new(vif); directed = t; end
      "l1d_locked_inv":          begin nb_tb_locked_inv t = new(vif); directed = t; end
      "l1d_permission_fill":     begin nb_tb_permission_fill t = new(vif); directed = t; end
      "sr4_slow_device":         begin nb_tb_sr4 t = new(vif); directed = t; end
      default:                   begin nb_tb_sr5 t = new(vif); directed = t; end
    endcase
    directed.apb.drive_idle();
    directed.run_directed(test);
  endtask

  // --------------------------------------------------------------------------
  // Test hooks
  // --------------------------------------------------------------------------
  // Knobs for the models, fixed quiet settings unless a test widens them
  virtual function bit choose_knobs();
    return cfg.randomize() with {
      num_ops == 1000;
      io_pct == 0;
      fault_pct == 0;
      atomic_pct == 0;
      fence_pct == 0;
      alloc_idle_pct == 0;
      issue_delay_max == 0;
      issue_idle_pct == 0;
      commit_idle_pct == 0;
      flush_per_mille == 0;
      gap_max == 0;
      l1_warm_pct == 100;
      l1_retry_pct == 0;
      l1_mshrs == 16;
      l1_fill_delay_max inside {[6 : 20]};
      l1_inv_per_mille == 0;
      l1_uncached_miss_pct == 0;
      tlb_miss_pct == 0;
      walk_delay_max inside {[2 : 12]};
      filter == `NB_FILTER_NUS_NRS;
      wrong_path_pct == 0;
    };
  endfunction

  // Holds the groups from the one given until the caller resumes them
  task pause_groups(int index);
    pause_at_group = index;
    while (!paused && !groups_done) @(posedge vif.clk);
  endtask

  function void resume_groups();
    pause_at_group = -1;
    paused         = 1'b0;
  endfunction

  virtual function void build_program();
  endfunction

  virtual task setup();
  endtask

  virtual task body();
    if (use_generator || group_first.size() == 0) while (!rob.finished()) @(posedge vif.clk);
    else while (!groups_done) @(posedge vif.clk);
  endtask

  virtual function void start_group(int index);
  endfunction

  virtual function void group_cycle(int index, longint t);
  endfunction

  virtual function void every_cycle();
  endfunction

  virtual function void committed(nb_tb_inst inst);
  endfunction

  virtual function void squash_seen(nb_tb_inst inst);
  endfunction

  virtual task final_check();
  endtask

  // --------------------------------------------------------------------------
  // Program building
  // --------------------------------------------------------------------------
  function bit [63:0] next_data();
    store_serial++;
    return 64'(store_serial) * 64'hD6E8_FEB8_6659_FD93 ^ 64'h5A5A_0F0F_3C3C_9696;
  endfunction

  function int add_op(bit [2:0] kind, bit [63:0] vaddr, bit [1:0] size, bit [63:0] pc = 0,
                      bit is_signed = 1'b0);
    nb_tb_op op;
    op           = new();
    op.index     = program_ops.size();
    op.kind      = kind;
    op.size      = size;
    op.is_signed = is_signed;
    op.func      = '0;
    op.aq        = 1'b0;
    op.rl        = 1'b0;
    op.offset    = 64'($urandom_range(2047));
    op.base      = vaddr - op.offset;
    op.data      = op.uses_store_port() ? next_data() : 64'h0;
    op.pc        = (pc != 0) ? pc : 64'h8000_0000 + 64'(4 * (op.index % 1024)) + 64'h1_0000;
    gen.expect_fault(op);
    program_ops.push_back(op);
    return op.index;
  endfunction

  function int add_load(bit [63:0] vaddr, bit [1:0] size = `NB_SZ_DOUBLE, bit [63:0] pc = 0);
    return add_op(`NB_OP_LOAD, vaddr, size, pc, size != `NB_SZ_DOUBLE && $urandom_range(1));
  endfunction

  function int add_store(bit [63:0] vaddr, bit [1:0] size = `NB_SZ_DOUBLE, bit [63:0] pc = 0);
    return add_op(`NB_OP_STORE, vaddr, size, pc);
  endfunction

  function void begin_group();
    group_first.push_back(program_ops.size());
  endfunction

  function void end_group();
    group_last.push_back(program_ops.size() - 1);
  endfunction

  // Page p (0 to 2) of region r, as the generator mapped them
  function bit [63:0] page_va(int r, int p);
    return gen.region[r] + 64'(p) * 64'h1000;
  endfunction

  // A line not used before in that page
  function bit [63:0] fresh_line(int r, int p);
    int key;
    key = 4 * r + p;
    if (!line_cursor.exists(key)) line_cursor[key] = 0;
    if (line_cursor[key] >= 64) $fatal(1, "testbench: page %0d of region %0d used up", p, r);
    line_cursor[key]++;
    return page_va(r, p) + 64'(64 * (line_cursor[key] - 1));
  endfunction

  function bit [51:0] vpn_of(bit [63:0] vaddr);
    return vaddr[63:12];
  endfunction

  function void warm_va(bit [63:0] vaddr);
    l1d.warm(golden.paddr_of(vaddr));
  endfunction

  // Another virtual page for the physical page behind vaddr
  function bit [63:0] synonym(bit [63:0] vaddr);
    bit [63:0] page;
    page = gen.fresh_pair();
    gen.pagemap.map(page[63:12], gen.pagemap.pages[vaddr[63:12]].ppn, 1'b0, `NB_TLB_OK);
    tlb.present[page[63:12]] = 1'b1;
    return page;
  endfunction

  // --------------------------------------------------------------------------
  // Issue schedule
  // --------------------------------------------------------------------------
  function void release_addr(int index, longint at);
    addr_at_of[index] = at;
  endfunction

  function void release_data(int index, longint at);
    data_at_of[index] = at;
  endfunction

  function void release_op(int index, longint at);
    addr_at_of[index] = at;
    data_at_of[index] = at;
  endfunction

  function void release_group(int index, longint at);
    for (int i = group_first[index]; i <= group_last[index]; i++) release_op(i, at);
  endfunction

  function void apply_schedule();
    foreach (rob.window[i]) begin
      int index;
      index = rob.window[i].op.index;
      rob.window[i].addr_at = addr_at_of.exists(index) ? addr_at_of[index] : FAR;
      rob.window[i].data_at = data_at_of.exists(index) ? data_at_of[index] : FAR;
    end
  endfunction

  // Youngest live instance of a program op
  function nb_tb_inst live(int index);
    for (int i = rob.window.size() - 1; i >= 0; i--)
      if (rob.window[i].op.index == index) return rob.window[i];
    return null;
  endfunction

  // Value of a load as a dependent op would receive it
  function bit value_of(int index, output bit [63:0] value);
    nb_tb_inst inst;
    value = '0;
    if (committed_at.exists(index)) begin
      value = committed_value[index];
      return 1'b1;
    end
    inst = live(index);
    if (inst == null) return 1'b0;
    if (inst.has_late) value = inst.late_value;
    else if (inst.has_value) value = inst.value;
    else return 1'b0;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Build
  // --------------------------------------------------------------------------
  function void build_directed(string test);
    cfg.test_name = test;
    if (!choose_knobs()) $fatal(1, "testbench: knobs of %s are unsatisfiable", test);
    cfg.override();
    cfg.print();

    gen     = new(cfg);
    golden  = new(gen.pagemap);
    tlb     = new(vif, cfg, gen.pagemap);
    l1d     = new(vif, cfg);
    golden.device = l1d.device;
    rob     = new(vif, cfg, golden);
    rob.gen = gen;
    if (use_generator) begin
      gen.build(ops);
      rob.ops = ops;
      foreach (gen.pool[i])
        if ($urandom_range(99) < cfg.l1_warm_pct) l1d.warm(golden.paddr_of(gen.pool[i]));
    end else begin
      gen.build_map();
      foreach (gen.pagemap.pages[v])
        if (gen.pagemap.pages[v].fault == `NB_TLB_OK) tlb.present[v] = 1'b1;
      build_program();
      if (group_first.size() != group_last.size())
        $fatal(1, "testbench: unterminated op group");
      rob.ops.delete();
      if (group_first.size() == 0) rob.ops = program_ops;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Groups, each allocated once the one before has committed
  // --------------------------------------------------------------------------
  function void sequence_groups();
    if (!traffic || use_generator || groups_done) return;
    if (group >= 0 && !rob.finished()) begin
      if (cycle - group_started > group_limit)
        $fatal(1, "group %0d: not finished after %0d cycles, oldest %s, cready LQ %0d SQ %0d",
               group, group_limit, rob.window.size() > 0 ? rob.window[0].op.describe() : "none",
               vif.m_cready_lq, vif.m_cready_sq);
      group_cycle(group, cycle - group_started);
      return;
    end
    if (group >= 0 && gap_until == 0) gap_until = cycle + GROUP_GAP;
    if (group >= 0 && cycle < gap_until) return;
    if (group + 1 == pause_at_group) begin
      paused = 1'b1;
      return;
    end

    group++;
    gap_until = 0;
    if (group >= group_first.size()) begin
      groups_done = 1'b1;
      return;
    end
    for (int i = group_first[group]; i <= group_last[group]; i++)
      rob.ops.push_back(program_ops[i]);
    group_started = cycle;
    start_group(group);
  endfunction

  // --------------------------------------------------------------------------
  // Port monitor, after the models have driven the cycle
  // --------------------------------------------------------------------------
  function void note_issue(bit valid, bit ready, bit [7:0] tag);
    nb_tb_inst inst;
    if (!(valid && ready)) return;
    inst = rob.find(tag);
    if (inst == null) return;
    issued_at[inst.op.index] = cycle;
  endfunction

  function void note_store_data();
    if (!(vif.s_std_valid && vif.s_std_ready)) return;
    foreach (rob.window[i])
      if (rob.window[i].op.uses_store_port() && rob.window[i].sq_idx == vif.s_std_sq_idx) begin
        data_sent[rob.window[i].op.index]    = vif.s_std_data;
        data_sent_at[rob.window[i].op.index] = cycle;
      end
  endfunction

  function nb_tb_inst from_snapshot(bit [7:0] tag);
    foreach (snapshot[i]) if (snapshot[i].tag == tag) return snapshot[i];
    return null;
  endfunction

  function void note_commits();
    nb_tb_inst inst;
    for (int s = 0; s < 4; s++) begin
      if (!vif.s_commit_valid[s]) continue;
      inst = from_snapshot(vif.s_commit_tag[8*s+:8]);
      if (inst == null) continue;
      committed_at[inst.op.index]    = cycle;
      committed_value[inst.op.index] = inst.has_late ? inst.late_value : inst.value;
      if (inst.op.kind == `NB_OP_STORE && !inst.op.fault && !inst.op.io) add_halves(inst.op);
      committed(inst);
    end
  endfunction

  function void note_squash();
    nb_tb_inst inst;
    if (!vif.m_squash_valid) return;
    inst = rob.find(vif.m_squash_tag);
    if (inst == null) inst = from_snapshot(vif.m_squash_tag);
    if (inst == null) return;
    squash_seen(inst);
  endfunction

  // Committed store bytes, one record per line touched
  function void add_halves(nb_tb_op op);
    nb_tb_store_half  half;
    bit [`NB_PA_W-1:0] paddr;
    half = null;
    for (int i = 0; i < op.bytes(); i++) begin
      paddr = golden.paddr_of(op.vaddr() + i);
      if (half == null || half.line != paddr[`NB_PA_W-1:6]) begin
        half       = new();
        half.index = op.index;
        half.line  = paddr[`NB_PA_W-1:6];
        half.mask  = '0;
        half.data  = '0;
        halves.push_back(half);
      end
      half.mask[paddr[5:0]]        = 1'b1;
      half.data[8*paddr[5:0]+:8]   = op.data[8*i+:8];
    end
  endfunction

  // A performed write must hold exactly the next committed stores of its line, in TSO also
  // the next committed stores of all lines
  function void check_order(nb_tb_line_write write);
    int        position[$];
    bit [63:0] mask;
    bit [511:0] data;
    bit        match;

    foreach (halves[i]) begin
      if (halves[i].line == write.line) position.push_back(i);
      else if (order_strict) break;
    end
    mask = '0;
    data = '0;
    foreach (position[n]) begin
      nb_tb_store_half half;
      half = halves[position[n]];
      for (int j = 0; j < 64; j++)
        if (half.mask[j]) data[8*j+:8] = half.data[8*j+:8];
      mask |= half.mask;
      if (mask != write.mask) continue;
      match = 1'b1;
      for (int j = 0; j < 64; j++)
        if (mask[j] && data[8*j+:8] != write.data[8*j+:8]) match = 1'b0;
      if (!match) continue;
      for (int k = n; k >= 0; k--) halves.delete(position[k]);
      return;
    end
    nb_tb_fail($sformatf("line write to %h (mask %h) performed in cycle %0d is not the next %s",
                         write.line, write.mask, write.cycle,
                         order_strict ? "group of committed stores" :
                                        "group of committed stores of its line"));
    if (halves.size() > 0)
      $display("  next committed store: op %0d line %h mask %h", halves[0].index, halves[0].line,
               halves[0].mask);
    // Drop the stores the write contains so one fault is reported once
    for (int i = halves.size() - 1; i >= 0; i--)
      if (halves[i].line == write.line && (halves[i].mask & ~write.mask) == '0) halves.delete(i);
  endfunction

  function void note_line_writes();
    nb_tb_line_write write;
    if (vif.m_l1wr_resp_valid) begin
      if (write_requests.size() == 0 || write_requests[0].cycle + 2 != cycle)
        nb_tb_fail("line-write response without a request two cycles before");
      else begin
        write = write_requests.pop_front();
        write_codes[vif.m_l1wr_resp_code]++;
        if (vif.m_l1wr_resp_code == `NB_WRESP_DONE && order_check && write.mask != '0 &&
            !write.uncached)
          check_order(write);
      end
    end
    if (vif.m_l1wr_req_valid) begin
      write          = new();
      write.cycle    = cycle;
      write.line     = vif.m_l1wr_req_line;
      write.data     = vif.m_l1wr_req_data;
      write.mask     = vif.m_l1wr_req_mask;
      write.uncached = vif.m_l1wr_req_uncached;
      write_requests.push_back(write);
      if (!line_requested.exists(write.line)) line_requested[write.line] = cycle;
    end
  endfunction

  task monitor();
    forever begin
      @(negedge vif.clk);
      #1;
      if (vif.rst) begin
        write_requests.delete();
        halves.delete();
        snapshot.delete();
        continue;
      end
      note_issue(vif.s_ld0_valid, vif.s_ld0_ready, vif.s_ld0_tag);
      note_issue(vif.s_ld1_valid, vif.s_ld1_ready, vif.s_ld1_tag);
      note_issue(vif.s_sta_valid, vif.s_sta_ready, vif.s_sta_tag);
      note_store_data();
      note_commits();
      note_squash();
      note_line_writes();
      snapshot = rob.window;
      sequence_groups();
      every_cycle();
      if (!use_generator) apply_schedule();
    end
  endtask

  // --------------------------------------------------------------------------
  // Overrides after the models, seen by the design at the next edge
  // --------------------------------------------------------------------------
  function void inject_remote_store();
    bit [`NB_LINE_W-1:0] line;
    line = remote_paddr[`NB_PA_W-1:6];
    for (int i = 0; i < remote_bytes; i++) begin
      l1d.mem.write(remote_paddr + i, remote_data[8*i+:8]);
      golden.mem.write(remote_paddr + i, remote_data[8*i+:8]);
    end
    l1d.resident.delete(line);
    l1d.last_inv[line]   = cycle;
    l1d.invalidations++;
    vif.s_l1ev_inv_valid = 1'b1;
    vif.s_l1ev_inv_line  = line;
    remote_pending       = 1'b0;
  endfunction

  task driver();
    forever begin
      @(posedge vif.clk);
      #2;
      if (vif.rst) continue;
      if (fake_head_on) vif.s_head_tag = fake_head;
      if (remote_pending && l1d.mshr_of(remote_paddr[`NB_PA_W-1:6]) < 0 &&
          !(vif.s_l1ev_fill_valid && vif.s_l1ev_fill_line == remote_paddr[`NB_PA_W-1:6]))
        inject_remote_store();
    end
  endtask

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  task read_counters();
    longint unsigned value;
    for (int i = 0; i < `NB_NUM_CNT; i++) begin
      apb.read_counter(i, value);
      counter_value[i] = value;
    end
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  task run_directed(string test);
    int errors;

    build_directed(test);
    fork
      clock_models();
      monitor();
      driver();
    join_none

    reset_for(4 + $urandom_range(4));
    configure(1'b0);
    apb.write(nb_tb_apb::REG_CNT_CTRL, nb_tb_apb::CNT_CLEAR);
    setup();
    rob.last_commit = cycle;
    traffic = 1'b1;
    if (cfg.achk_toggle > 0)
      fork
        toggle_achk();
      join_none

    body();
    wait_quiet();
    traffic = 1'b0;

    errors = l1d.mem.compare(golden.mem, "memory");
    if (errors > 0) nb_tb_fail($sformatf("%0d memory bytes differ after the drain", errors));
    l1d.final_check();
    if (order_check && halves.size() > 0)
      nb_tb_fail($sformatf("%0d committed store records never reached the L1D, first op %0d",
                           halves.size(), halves[0].index));
    $display("checked %0d committed loads against the reference", rob.checked_loads);
    $display("line writes: %0d done, %0d miss, %0d order, %0d busy", write_codes[0],
             write_codes[1], write_codes[2], write_codes[3]);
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

`include "directed/nb_tb_directed_tests.svh"
`include "directed/nb_tb_directed_l1d.svh"
`include "directed/nb_tb_directed_mp.svh"
`include "directed/nb_tb_directed_head.svh"
`include "directed/nb_tb_directed_order.svh"
`include "directed/nb_tb_directed_commit.svh"
`include "directed/nb_tb_directed_relook.svh"
