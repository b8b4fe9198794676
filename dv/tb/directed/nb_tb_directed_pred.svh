// ============================================================================
// nb_tb_directed_pred.svh : repeated true dependence and the store-set predictor
// ============================================================================

// ----------------------------------------------------------------------------
// One store and load pair repeated with the same PCs, the store address late
// ----------------------------------------------------------------------------
// Phases 0 to 3 keep the reset clear period and phases 4 to 7 stop the clear.
// Even phases run with the address check off and odd ones with it on. Phases
// 0, 1, 4 and 5 give each pair a group of its own, which starts once the pair
// before has committed, and the others allocate the pairs back to back, up to
// four ops per cycle, as a loop fills the window. The pairs of phases 0 and 1 are
// played in two halves, before and after the first periodic sweep, so that
// the sweep falls between two pairs of each and never on a pair.
class nb_tb_pred_repeat extends nb_tb_directed;

  localparam int        PAIRS        = 100;
  localparam int        PHASES       = 8;
  localparam int        BASE         = 4;
  localparam int        LATE         = 11;
  localparam longint    CLEAR_PERIOD = 65536;
  localparam longint    SWEEP        = 512;
  localparam longint    SWEEP_WAIT   = 600;
  localparam longint    MARGIN       = 64;
  localparam int        WINDOWS      = 2;
  localparam int        SHOWN        = 4;
  localparam bit [63:0] PC_BASE      = 64'h8020_0000;

  // Pairs in program order, and the groups that hold them
  int              pair_phase[$];
  int              pair_number[$];
  int              pair_store[$];
  int              pair_load[$];
  int              pair_group[$];
  int              pair_of_op[int];
  int              group_pair[int];
  bit              stream_group[int];
  longint          group_start_at[int];
  longint          alloc_at[int];
  longint          addr_after[int];

  // Runs of pairs of one phase between two pauses
  int              segment_phase[$];
  int              segment_first[$];

  // Load results and squashes, per op index
  nb_tb_inst       wb_inst[int];
  longint          wb_at[int];
  bit [63:0]       wb_value[int];
  longint          squash_at[int];
  bit [7:0]        squash_tag[int];

  // Periodic sweeps, as the clear period places them
  longint          reset_end;
  longint          clear_stop_at;
  longint          window_start[$];
  longint          window_end[$];
  bit              swept;

  // Counters and squashes per phase
  bit [31:0]       segment_base[`NB_NUM_CNT];
  longint unsigned phase_count[PHASES][`NB_NUM_CNT];
  int              port_squashes[PHASES];
  int              total_squashes;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    reset_end     = -1;
    clear_stop_at = FAR;
    group_limit   = 20000;
  endfunction

  function bit clear_on(int phase);
    return phase < 4;
  endfunction

  function bit check_on(int phase);
    return phase % 2 == 1;
  endfunction

  function bit back_to_back(int phase);
    return phase % 4 >= 2;
  endfunction

  function string phase_name(int phase);
    return $sformatf("PRED_CLEAR %0d, check %s, %s", clear_on(phase) ? CLEAR_PERIOD : 0,
                     nb_tb_pick(check_on(phase), "on", "off"),
                     nb_tb_pick(back_to_back(phase), "back to back", "one group a pair"));
  endfunction

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------
  function void add_segment(int phase, int first, int count, bit [63:0] vaddr);
    bit [63:0] pc;
    pc = PC_BASE + 64'(256 * phase);
    segment_phase.push_back(phase);
    segment_first.push_back(group_first.size());
    if (back_to_back(phase)) begin
      stream_group[group_first.size()] = 1'b1;
      begin_group();
    end
    for (int n = first; n < first + count; n++) begin
      if (!back_to_back(phase)) begin
        group_pair[group_first.size()] = pair_load.size();
        begin_group();
      end
      pair_group.push_back(group_first.size() - 1);
      pair_store.push_back(add_store(vaddr, `NB_SZ_DOUBLE, pc));
      pair_load.push_back(add_op(`NB_OP_LOAD, vaddr, `NB_SZ_DOUBLE, pc + 4, 1'b0));
      if (!back_to_back(phase)) end_group();
      pair_phase.push_back(phase);
      pair_number.push_back(n);
      pair_of_op[pair_load[$]]  = pair_load.size() - 1;
      pair_of_op[pair_store[$]] = pair_load.size() - 1;
    end
    if (back_to_back(phase)) end_group();
  endfunction

  // Each phase has its own PCs and its own address A
  virtual function void build_program();
    bit [63:0] vaddr[PHASES];
    for (int p = 0; p < PHASES; p++) begin
      vaddr[p] = fresh_line(p % 3, p / 3) + 64'(8 * p);
      warm_va(vaddr[p]);
    end
    add_segment(0, 0, PAIRS / 2, vaddr[0]);
    add_segment(1, 0, PAIRS / 2, vaddr[1]);
    add_segment(0, PAIRS / 2, PAIRS - PAIRS / 2, vaddr[0]);
    add_segment(1, PAIRS / 2, PAIRS - PAIRS / 2, vaddr[1]);
    for (int p = 2; p < PHASES; p++) add_segment(p, 0, PAIRS, vaddr[p]);
  endfunction

  // Store data first, the load early and the store address late, counted from the group
  // start or, back to back, from each allocation
  virtual function void start_group(int index);
    int pair;
    group_start_at[index] = cycle;
    cfg.alloc_every_cycle = stream_group.exists(index);
    if (stream_group.exists(index)) return;
    pair = group_pair[index];
    release_data(pair_store[pair], cycle + 1);
    release_op(pair_load[pair], cycle + BASE);
    release_addr(pair_store[pair], cycle + BASE + LATE);
  endfunction

  // An instance fetched again after a flush is timed from its own allocation. Back to back,
  // the load ports can be busy with re-issued loads for many cycles, so a store address is
  // held until its own load has issued and is then sent no sooner than LATE - BASE later.
  function void time_allocations();
    foreach (rob.window[i]) begin
      nb_tb_inst inst;
      int        index;
      int        pair;
      inst  = rob.window[i];
      index = inst.op.index;
      if (!pair_of_op.exists(index)) continue;
      if (alloc_at.exists(index) && alloc_at[index] == inst.alloc_cycle) continue;
      alloc_at[index] = inst.alloc_cycle;
      pair            = pair_of_op[index];
      if (!stream_group.exists(pair_group[pair])) continue;
      if (index == pair_store[pair]) begin
        release_data(index, inst.alloc_cycle + 1);
        release_addr(index, FAR);
        addr_after[index] = inst.alloc_cycle + BASE + LATE;
      end else release_op(index, inst.alloc_cycle + BASE);
    end
  endfunction

  function void time_store_addresses();
    int released[$];
    foreach (addr_after[index]) begin
      int load;
      load = pair_load[pair_of_op[index]];
      if (!issued_at.exists(load) || !alloc_at.exists(load) || issued_at[load] < alloc_at[load])
        continue;
      release_addr(index, issued_at[load] + LATE - BASE > addr_after[index] ?
                   issued_at[load] + LATE - BASE : addr_after[index]);
      released.push_back(index);
    end
    foreach (released[i]) addr_after.delete(released[i]);
  endfunction

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  function bit is_pair_load(int index);
    return pair_of_op.exists(index) && pair_load[pair_of_op[index]] == index;
  endfunction

  function void note_writeback(bit valid, bit [7:0] tag, bit [63:0] data);
    nb_tb_inst inst;
    if (!valid) return;
    inst = rob.find(tag);
    if (inst == null || !is_pair_load(inst.op.index)) return;
    if (wb_inst.exists(inst.op.index) && wb_inst[inst.op.index] == inst) return;
    wb_inst[inst.op.index]  = inst;
    wb_at[inst.op.index]    = cycle;
    wb_value[inst.op.index] = data;
  endfunction

  virtual function void every_cycle();
    if (reset_end < 0) reset_end = cycle;
    if (!traffic) return;
    time_allocations();
    time_store_addresses();
    note_writeback(vif.m_ld0_wb_valid, vif.m_ld0_wb_tag, vif.m_ld0_wb_data);
    note_writeback(vif.m_ld1_wb_valid, vif.m_ld1_wb_tag, vif.m_ld1_wb_data);
  endfunction

  virtual function void squash_seen(nb_tb_inst inst);
    total_squashes++;
    if (!is_pair_load(inst.op.index)) return;
    squash_at[inst.op.index]  = cycle;
    squash_tag[inst.op.index] = inst.tag;
    port_squashes[pair_phase[pair_of_op[inst.op.index]]]++;
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  task set_check(bit on);
    bit [31:0] value;
    $display("pred_repeat: check %s from cycle %0d", nb_tb_pick(on, "on", "off"), cycle);
    cfg.achk = on;
    apb.write(nb_tb_apb::REG_FILTER, cfg.filter_word());
    apb.read(nb_tb_apb::REG_FILTER, value);
    if (value != cfg.filter_word())
      nb_tb_fail($sformatf("FILTER reads %h after a write of %h", value, cfg.filter_word()));
  endtask

  task stop_clear();
    bit [31:0] value;
    apb.write(nb_tb_apb::REG_PRED_CLEAR, 32'h0);
    apb.read(nb_tb_apb::REG_PRED_CLEAR, value);
    if (value != 32'h0) nb_tb_fail($sformatf("PRED_CLEAR reads %h after a write of 0", value));
    clear_stop_at = cycle;
    $display("pred_repeat: periodic clear stopped in cycle %0d", cycle);
  endtask

  // A period may be counted from reset or from the end of the sweep before it, so each
  // window spans both readings. The sweep after reset takes the first 512 cycles.
  virtual task setup();
    bit [31:0] value;
    repeat (SWEEP_WAIT) @(posedge vif.clk);
    apb.read(nb_tb_apb::REG_PRED_CTRL, value);
    if (value != 32'h1) nb_tb_fail($sformatf("PRED_CTRL reads %h after reset", value));
    apb.read(nb_tb_apb::REG_PRED_CLEAR, value);
    if (value != 32'(CLEAR_PERIOD)) nb_tb_fail($sformatf("PRED_CLEAR reads %h after reset", value));
    for (int k = 1; k <= WINDOWS; k++) begin
      window_start.push_back(reset_end + k * CLEAR_PERIOD - MARGIN);
      window_end.push_back(reset_end + k * (CLEAR_PERIOD + SWEEP) + SWEEP + MARGIN);
      $display("pred_repeat: reset ended in cycle %0d, periodic sweep %0d falls within cycles %0d to %0d",
               reset_end, k, window_start[$], window_end[$]);
    end
    set_check(check_on(segment_phase[0]));
    read_counters();
    segment_base = counter_value;
  endtask

  // --------------------------------------------------------------------------
  // Segments
  // --------------------------------------------------------------------------
  task between(int next);
    int phase;
    phase = segment_phase[next];
    if (clear_on(phase) && pair_number[segment_first[next]] != 0 && !swept) begin
      $display("pred_repeat: pairs paused in cycle %0d until periodic sweep 1 has ended",
               cycle);
      while (cycle <= window_end[0]) @(posedge vif.clk);
      swept = 1'b1;
    end
    if (!clear_on(phase) && clear_stop_at == FAR) stop_clear();
    if (check_on(phase) != cfg.achk) set_check(check_on(phase));
  endtask

  virtual task body();
    for (int s = 0; s < segment_phase.size(); s++) begin
      if (s + 1 < segment_phase.size()) pause_groups(segment_first[s + 1]);
      else while (!groups_done) @(posedge vif.clk);
      read_counters();
      for (int i = 0; i < `NB_NUM_CNT; i++)
        phase_count[segment_phase[s]][i] += 32'(counter_value[i] - segment_base[i]);
      if (s + 1 == segment_phase.size()) break;
      between(s + 1);
      read_counters();
      segment_base = counter_value;

      // The pause is no stall of the LSU, so the watchdog starts again
      rob.last_commit = cycle;
      resume_groups();
    end
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Group start, or back to back the allocation of the store's last instance
  function longint pair_start(int pair);
    if (stream_group.exists(pair_group[pair]))
      return alloc_at.exists(pair_store[pair]) ? alloc_at[pair_store[pair]] : -1;
    return group_start_at.exists(pair_group[pair]) ? group_start_at[pair_group[pair]] : -1;
  endfunction

  function longint pair_end(int pair);
    longint done;
    done = pair_start(pair);
    if (committed_at.exists(pair_load[pair]) && committed_at[pair_load[pair]] > done)
      done = committed_at[pair_load[pair]];
    if (committed_at.exists(pair_store[pair]) && committed_at[pair_store[pair]] > done)
      done = committed_at[pair_store[pair]];
    return done;
  endfunction

  function longint at_or_none(longint stamps[int], int index);
    return stamps.exists(index) ? stamps[index] : -1;
  endfunction

  function string describe_pair(int pair);
    int load;
    int store;
    load  = pair_load[pair];
    store = pair_store[pair];
    return $sformatf("pair %0d (store op %0d, load op %0d): %s %0d, store data %h, load issued in cycle %0d and written back in cycle %0d with %h, store address issued in cycle %0d, squash in cycle %0d tag %h",
                     pair_number[pair], store, load,
                     nb_tb_pick(stream_group.exists(pair_group[pair]), "store allocated in cycle",
                                "group from cycle"), pair_start(pair),
                     program_ops[store].data, at_or_none(issued_at, load), at_or_none(wb_at, load),
                     wb_value.exists(load) ? wb_value[load] : 64'h0, at_or_none(issued_at, store),
                     at_or_none(squash_at, load), squash_tag.exists(load) ? squash_tag[load] : 8'h0);
  endfunction

  // Every pair must have run with its load ahead of the store address, clear of the sweeps
  function void check_pairs();
    longint done;
    foreach (pair_load[i]) begin
      int load;
      int store;
      load  = pair_load[i];
      store = pair_store[i];
      if (pair_start(i) < 0 || !committed_at.exists(load) || !committed_at.exists(store)) begin
        nb_tb_fail($sformatf("pred_repeat: %s, pair %0d never committed", phase_name(pair_phase[i]),
                             pair_number[i]));
        continue;
      end
      if (!issued_at.exists(load) || !issued_at.exists(store) || issued_at[load] >= issued_at[store])
        nb_tb_fail($sformatf("pred_repeat: %s, pair %0d did not issue its load ahead of the store address, %s",
                             phase_name(pair_phase[i]), pair_number[i], describe_pair(i)));
      if (committed_value[load] != program_ops[store].data)
        nb_tb_fail($sformatf("pred_repeat: %s, pair %0d load committed %h, its store wrote %h",
                             phase_name(pair_phase[i]), pair_number[i], committed_value[load],
                             program_ops[store].data));
      done = pair_end(i);
      if (clear_on(pair_phase[i]))
        foreach (window_start[k])
          if (window_start[k] < clear_stop_at && pair_start(i) <= window_end[k] &&
              done >= window_start[k])
            nb_tb_fail($sformatf("testbench: %s, pair %0d ran from cycle %0d to %0d, inside sweep window %0d",
                                 phase_name(pair_phase[i]), pair_number[i], pair_start(i), done,
                                 k + 1));
      if (!clear_on(pair_phase[i]) && pair_start(i) <= clear_stop_at)
        nb_tb_fail($sformatf("testbench: %s, pair %0d started before the clear was stopped",
                             phase_name(pair_phase[i]), pair_number[i]));
    end
    foreach (window_start[k])
      if (clear_stop_at >= window_start[k] && clear_stop_at <= window_end[k])
        nb_tb_fail($sformatf("testbench: the clear was stopped inside sweep window %0d", k + 1));
  endfunction

  // The first pair trains the predictor and every sweep allows one more training squash
  function void check_phase(int phase);
    int     allowance;
    int     sweeps;
    int     held;
    int     pairs;
    int     extra;
    int     after_sweep;
    bit     pending;
    longint last_end;
    string  squashed;
    longint cause_sum;

    allowance   = 1;
    sweeps      = 0;
    held        = 0;
    pairs       = 0;
    extra       = 0;
    after_sweep = 0;
    pending     = 1'b0;
    last_end    = -1;
    squashed    = "";
    foreach (pair_load[i]) begin
      int load;
      int store;
      if (pair_phase[i] != phase) continue;
      load  = pair_load[i];
      store = pair_store[i];
      pairs++;

      if (clear_on(phase) && last_end >= 0)
        foreach (window_start[k])
          if (window_start[k] < clear_stop_at && window_start[k] > last_end &&
              window_end[k] < pair_start(i)) begin
            sweeps++;
            allowance = 1;
            pending   = 1'b1;
            $display("pred_repeat: %s, sweep %0d fell between pairs %0d and %0d", phase_name(phase),
                     k + 1, pair_number[i] - 1, pair_number[i]);
          end

      if (pair_number[i] == 0) begin
        if (squash_at.exists(load))
          $display("pred_repeat: %s, case reached: %s", phase_name(phase), describe_pair(i));
        else
          nb_tb_fail($sformatf("pred_repeat: %s, case not reached, the first pair did not squash: %s",
                               phase_name(phase), describe_pair(i)));
      end

      if (squash_at.exists(load)) begin
        squashed = {squashed, $sformatf(" %0d", pair_number[i])};
        if (allowance > 0) begin
          allowance = 0;
          if (pending) after_sweep++;
        end else begin
          extra++;
          if (extra <= SHOWN)
            $display("pred_repeat: %s, squash after training: %s", phase_name(phase),
                     describe_pair(i));
        end
      end
      pending = 1'b0;

      if (wb_at.exists(load) && issued_at.exists(store) && wb_at[load] > issued_at[store]) held++;
      last_end = pair_end(i);
    end

    $display("pred_repeat: %s: %0d pairs, %0d squash%s (pairs%s), %0d sweep%s between pairs, %0d training squash%s after a sweep, %0d loads held until their store address issued",
             phase_name(phase), pairs, port_squashes[phase],
             nb_tb_pick(port_squashes[phase] == 1, "", "es"), squashed, sweeps,
             nb_tb_pick(sweeps == 1, "", "s"), after_sweep, nb_tb_pick(after_sweep == 1, "", "es"),
             held);
    $display("pred_repeat: %s: SQUASH_UNRES %0d SQUASH_EPOCH %0d SQUASH_BOTH %0d SQUASH_OTHER %0d REPLAY %0d REPLAY_UNRES %0d CHECK_SAVED %0d STALL_PRED %0d PRED_CONFLICT %0d FWD_SQ %0d FWD_SB %0d",
             phase_name(phase), phase_count[phase][`NB_CNT_SQUASH_UNRES],
             phase_count[phase][`NB_CNT_SQUASH_EPOCH], phase_count[phase][`NB_CNT_SQUASH_BOTH],
             phase_count[phase][`NB_CNT_SQUASH_OTHER], phase_count[phase][`NB_CNT_REPLAY],
             phase_count[phase][`NB_CNT_REPLAY_UNRES], phase_count[phase][`NB_CNT_CHECK_SAVED],
             phase_count[phase][`NB_CNT_STALL_PRED], phase_count[phase][`NB_CNT_PRED_CONFLICT],
             phase_count[phase][`NB_CNT_FWD_SQ], phase_count[phase][`NB_CNT_FWD_SB]);
    if (clear_on(phase) && !back_to_back(phase) && sweeps == 0)
      nb_tb_fail($sformatf("testbench: %s, no sweep fell between two pairs", phase_name(phase)));
    if (sweeps > after_sweep)
      $display("pred_repeat: %s, %0d sweep%s gave no training squash", phase_name(phase),
               sweeps - after_sweep, nb_tb_pick(sweeps - after_sweep == 1, "", "s"));
    if (extra > 0)
      nb_tb_fail($sformatf("pred_repeat: %s, %0d squashes after the predictor was trained, expected none",
                           phase_name(phase), extra));

    cause_sum = phase_count[phase][`NB_CNT_SQUASH_UNRES] + phase_count[phase][`NB_CNT_SQUASH_EPOCH] +
                phase_count[phase][`NB_CNT_SQUASH_BOTH] + phase_count[phase][`NB_CNT_SQUASH_OTHER];
    if (cause_sum != port_squashes[phase])
      nb_tb_fail($sformatf("pred_repeat: %s, the squash counters add up to %0d, the squash port showed %0d",
                           phase_name(phase), cause_sum, port_squashes[phase]));
  endfunction

  virtual task final_check();
    int pairs;
    check_pairs();
    for (int p = 0; p < PHASES; p++) check_phase(p);
    pairs = pair_load.size();
    $display("pred_repeat: %0d pairs, %0d squash%s", pairs, total_squashes,
             nb_tb_pick(total_squashes == 1, "", "es"));
  endtask

endclass

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
class nb_tb_pred_tests;

  static function bit owns(string test);
    return test == "pred_repeat";
  endfunction

  static function nb_tb_directed create(virtual nb_lsu_if vif, string test);
    nb_tb_pred_repeat t;
    t = new(vif);
    return t;
  endfunction

endclass
