// ============================================================================
// nb_tb_directed_order.svh : load order across IO loads and squash holds
// ============================================================================

// ----------------------------------------------------------------------------
// Cached load reordered ahead of an IO load, its line written before the device read
// ----------------------------------------------------------------------------
class nb_tb_io_fill_epoch extends nb_tb_directed;

  localparam int ROUNDS     = 16;
  localparam int WRITE_AT   = 8;
  localparam int HOLD_CYCLE = 22;

  int        io_load[$];
  int        cached_load[$];
  bit        device_miss[$];
  bit [63:0] written[$];

  // What the ports showed in each round
  longint    value_at[int];
  longint    write_at[int];
  longint    device_at[int];
  bit [1:0]  device_code[int];
  longint    answer_at[int];
  int        fills_between[int];
  bit        write_armed;
  longint    pending_device;
  int        reached;
  int        stale;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    pending_device = -1;
  endfunction

  // No-recent-miss filter with the address check off
  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.filter      = `NB_FILTER_NUS_NRM;
    cfg.achk        = 1'b0;
    cfg.achk_toggle = 0;
    return 1'b1;
  endfunction

  // Even rounds have the device answer hit, odd rounds miss and then fill
  virtual function void build_program();
    bit [63:0] line;
    for (int g = 0; g < ROUNDS; g++) begin
      line = fresh_line(g % 3, g % 2);
      begin_group();
      io_load.push_back(add_load(gen.io_page + 64'(64 * g), `NB_SZ_DOUBLE));
      cached_load.push_back(add_load(line + 64'(8 * (g % 8)), `NB_SZ_DOUBLE));
      end_group();
      warm_va(line);
      device_miss.push_back(g % 2);
      written.push_back(next_data());
    end
  endfunction

  // A non-memory op older than both loads holds the head until HOLD_CYCLE
  virtual function void start_group(int index);
    fake_head    = rob.next_tag;
    fake_head_on = 1'b1;
    rob.next_tag = fake_head + 8'd1;
    write_armed  = 1'b0;
    cfg.l1_uncached_miss_pct = device_miss[index] ? 100 : 0;
    release_op(io_load[index], cycle + 2);
    release_op(cached_load[index], cycle + 2);
  endfunction

  virtual function void group_cycle(int index, longint t);
    bit [`NB_PA_W-1:0] paddr;
    if (t == WRITE_AT && !write_armed) begin
      paddr          = golden.paddr_of(program_ops[cached_load[index]].vaddr());
      remote_paddr   = paddr;
      remote_bytes   = 8;
      remote_data    = written[index];
      remote_pending = 1'b1;
      write_armed    = 1'b1;
    end
    if (t >= HOLD_CYCLE) fake_head_on = 1'b0;
  endfunction

  virtual function void every_cycle();
    nb_tb_inst         inst;
    bit [`NB_PA_W-1:0] paddr;
    if (!traffic || group < 0 || group >= ROUNDS) return;

    inst = live(cached_load[group]);
    if (inst != null && inst.has_value && !value_at.exists(group)) value_at[group] = cycle;
    paddr = golden.paddr_of(program_ops[cached_load[group]].vaddr());
    if (vif.s_l1ev_inv_valid && vif.s_l1ev_inv_line == paddr[`NB_PA_W-1:6] &&
        !write_at.exists(group))
      write_at[group] = cycle;

    // First uncached request of the round and its answer
    if (pending_device >= 0 && pending_device + 2 == cycle && vif.m_l1rp_resp_valid) begin
      device_code[group] = vif.m_l1rp_resp_code;
      answer_at[group]   = cycle;
      pending_device     = -1;
    end
    if (vif.m_l1rp_req_valid && vif.m_l1rp_req_kind == `NB_RKIND_UNCACHED &&
        !vif.m_l1rp_req_mshr_valid && !device_at.exists(group)) begin
      device_at[group] = cycle;
      pending_device   = cycle;
    end

    // Fills from the early value to the device answer
    if (!fills_between.exists(group)) fills_between[group] = 0;
    if (vif.s_l1ev_fill_valid && value_at.exists(group) && !answer_at.exists(group))
      fills_between[group]++;
  endfunction

  // The write came before the device read and the cached load is ordered after the IO load,
  // so the load must commit the written value
  virtual task final_check();
    bit staged;
    for (int g = 0; g < ROUNDS; g++) begin
      staged = value_at.exists(g) && write_at.exists(g) && device_at.exists(g) &&
               answer_at.exists(g) && value_at[g] < write_at[g] && write_at[g] < device_at[g];
      if (staged && !device_miss[g])
        staged = device_code[g] == `NB_RESP_HIT && fills_between[g] == 0;
      if (staged && device_miss[g]) staged = device_code[g] == `NB_RESP_MISS;
      if (!staged) begin
        nb_tb_fail($sformatf("io fill epoch: round %0d did not reach its case", g));
        continue;
      end
      reached++;
      $display("io fill epoch: round %0d device %s, early value in cycle %0d, write in cycle %0d, device read in cycle %0d",
               g, nb_tb_pick(device_miss[g], "miss then fill", "hit"), value_at[g], write_at[g],
               device_at[g]);
      if (!committed_at.exists(cached_load[g])) begin
        nb_tb_fail($sformatf("io fill epoch: round %0d load op %0d never committed", g,
                             cached_load[g]));
        continue;
      end
      if (committed_value[cached_load[g]] != written[g]) begin
        stale++;
        nb_tb_fail($sformatf("io fill epoch: round %0d load op %0d committed %h, written %h before the device read (device %s)",
                             g, cached_load[g], committed_value[cached_load[g]], written[g],
                             nb_tb_pick(device_miss[g], "miss", "hit")));
      end
    end
    $display("io fill epoch: %0d of %0d rounds reached, %0d stale values committed", reached,
             ROUNDS, stale);
  endtask

endclass

// ----------------------------------------------------------------------------
// Younger branch flush between a squash and the squash's own flush
// ----------------------------------------------------------------------------
class nb_tb_squash_hold_order extends nb_tb_directed;

  localparam int ROUNDS     = 16;
  localparam int LATE_ISSUE = 32;
  localparam int WRITE_AT   = 7;
  localparam int BETWEEN    = 3;
  localparam int AFTER      = 3;

  // Per round: late load, squashed load, loads before and after the branch
  int        late_load[$];
  int        squashed_load[$];
  int        before_branch[$][$];
  int        after_branch[$][$];

  bit        write_armed;
  nb_tb_inst branch_flush_inst;
  longint    branch_flush_at;
  longint    rewrite_at;
  longint    squash_of[int];
  longint    branch_of[int];
  longint    rewrite_of[int];
  longint    own_flush_of[int];
  int        reached;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    branch_flush_at = -1;
    rewrite_at      = -1;
  endfunction

  virtual task setup();
    apb.write(nb_tb_apb::REG_PRED_CTRL, 32'h0);
    fork
      flush_driver();
    join_none
  endtask

  // Late load on a line of its own, the squashed load, the loads before the branch (the
  // first on a quiet line, the others on the squashed load's line), then loads on a third
  // line after the branch
  virtual function void build_program();
    bit [63:0] shared_line;
    int        loads[$];
    for (int g = 0; g < ROUNDS; g++) begin
      shared_line = fresh_line(g % 3, 0);
      begin_group();
      late_load.push_back(add_load(fresh_line(g % 3, 1)));
      squashed_load.push_back(add_load(shared_line));
      loads.delete();
      loads.push_back(add_load(fresh_line(g % 3, 1)));
      for (int i = 1; i < BETWEEN; i++) loads.push_back(add_load(shared_line + 64'(8 * i)));
      before_branch.push_back(loads);
      loads.delete();
      for (int i = 0; i < AFTER; i++) loads.push_back(add_load(fresh_line(g % 3, 2) + 64'(8 * i)));
      after_branch.push_back(loads);
      end_group();
      warm_va(shared_line);
      warm_va(program_ops[late_load[g]].vaddr());
      warm_va(program_ops[before_branch[g][0]].vaddr());
      warm_va(program_ops[after_branch[g][0]].vaddr());
    end
  endfunction

  virtual function void start_group(int index);
    write_armed = 1'b0;
    release_op(late_load[index], cycle + LATE_ISSUE);
    release_op(squashed_load[index], cycle + 2);
    foreach (before_branch[index][i]) release_op(before_branch[index][i], cycle + 2);
    foreach (after_branch[index][i]) release_op(after_branch[index][i], cycle + 3);
  endfunction

  function void remote_write(int index);
    remote_paddr   = golden.paddr_of(program_ops[index].vaddr());
    remote_bytes   = 8;
    remote_data    = next_data();
    remote_pending = 1'b1;
  endfunction

  // First write of the squashed load's bytes, six cycles after allocation
  virtual function void group_cycle(int index, longint t);
    if (t == WRITE_AT && !write_armed) begin
      remote_write(squashed_load[index]);
      write_armed = 1'b1;
    end
  endfunction

  // The branch flush comes in the next cycle, the squash's own flush two to five cycles later,
  // and the line is written again in between
  virtual function void squash_seen(nb_tb_inst inst);
    if (group < 0 || group >= ROUNDS || inst.op.index != squashed_load[group]) return;
    squash_of[group]      = cycle;
    branch_flush_inst     = live(after_branch[group][0]);
    branch_flush_at       = cycle + 1;
    rewrite_at            = cycle + 1;
    rob.squash_flush_at   = cycle + 3 + $urandom_range(3);
  endfunction

  virtual function void every_cycle();
    bit [`NB_PA_W-1:0] paddr;
    if (!traffic || group < 0 || group >= ROUNDS) return;
    if (rewrite_at >= 0 && cycle == rewrite_at) begin
      remote_write(before_branch[group][1]);
      rewrite_at = -1;
    end
    paddr = golden.paddr_of(program_ops[squashed_load[group]].vaddr());
    if (vif.s_l1ev_inv_valid && vif.s_l1ev_inv_line == paddr[`NB_PA_W-1:6] &&
        squash_of.exists(group) && cycle > squash_of[group] && !rewrite_of.exists(group))
      rewrite_of[group] = cycle;
    if (vif.s_flush_valid && squash_of.exists(group) && !own_flush_of.exists(group) &&
        branch_of.exists(group) && cycle > branch_of[group])
      own_flush_of[group] = cycle;
  endfunction

  // The branch flush is added after the ROB model has driven the cycle, which neither
  // allocates nor flushes while the squash is pending
  task flush_driver();
    forever begin
      @(posedge vif.clk);
      #3;
      if (vif.rst || branch_flush_inst == null || cycle < branch_flush_at) continue;
      if (cycle == branch_flush_at && vif.s_alloc_valid == 0 && !vif.s_flush_valid &&
          rob.position(branch_flush_inst.tag) > 0 &&
          rob.window[rob.position(branch_flush_inst.tag)] == branch_flush_inst) begin
        rob.flush(branch_flush_inst.tag);
        rob.branch_flushes++;
        branch_of[group] = cycle;
      end
      branch_flush_inst = null;
    end
  endtask

  virtual task final_check();
    for (int g = 0; g < ROUNDS; g++) begin
      if (!squash_of.exists(g) || !branch_of.exists(g) || !own_flush_of.exists(g) ||
          !rewrite_of.exists(g) || rewrite_of[g] >= own_flush_of[g]) begin
        nb_tb_fail($sformatf("squash hold: round %0d did not reach its case", g));
        continue;
      end
      reached++;
      $display("squash hold: round %0d squash in cycle %0d, branch flush %0d, write %0d, own flush %0d",
               g, squash_of[g], branch_of[g], rewrite_of[g], own_flush_of[g]);
    end
    $display("squash hold: %0d of %0d rounds reached", reached, ROUNDS);
  endtask

endclass

// ----------------------------------------------------------------------------
// Names of the tests in this file
// ----------------------------------------------------------------------------
class nb_tb_order_tests;

  static function bit owns(string test);
    return test inside {"io_fill_epoch", "squash_hold"};
  endfunction

  static function nb_tb_directed create(virtual nb_lsu_if vif, string test);
    case (test)
      "io_fill_epoch": begin nb_tb_io_fill_epoch t = new(vif); return t; end
      default:         begin nb_tb_squash_hold_order t = new(vif); return t; end
    endcase
  endfunction

endclass
