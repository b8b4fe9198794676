// ============================================================================
// nb_tb_perf.svh : load-to-use, throughput and replay-port targets
// ============================================================================

// ----------------------------------------------------------------------------
// Load-to-use on an L1D hit, alone and with forwarding from the SQ and the SB
// ----------------------------------------------------------------------------
class nb_tb_load_to_use extends nb_tb_directed;

  localparam int CASE_HIT    = 0;
  localparam int CASE_SQ     = 1;
  localparam int CASE_SB     = 2;
  localparam int CASES       = 3;
  localparam int ROUNDS      = 8;
  localparam int TARGET      = 4;
  localparam int WAKE_CYCLE  = 1;
  localparam int SB_SETTLE   = 3;

  int        kind[$];
  int        blocker[$];
  int        store_a[$];
  int        store_b[$];
  int        load_a[$];
  int        load_b[$];
  int        consumer_a[$];
  int        consumer_b[$];
  bit        released;
  bit        stores_released;
  longint    drained_at;
  bit [`NB_LINE_W-1:0] held_line[2];

  // Port timing per load op
  longint    wake_at[int];
  longint    wb_at[int];
  bit        cancelled[int];
  int        measured[CASES][$];
  int        late_consumers;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    order_check = 1'b1;
  endfunction

  // Fills come late, so an SB entry refused for a miss stays searchable
  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.l1_fill_delay_max = 40;
    return 1'b1;
  endfunction

  function void read_only(bit [63:0] vaddr);
    bit [`NB_PA_W-1:0] paddr;
    paddr = golden.paddr_of(vaddr);
    l1d.resident[paddr[`NB_PA_W-1:6]] = 1'b1;
    l1d.writable.delete(paddr[`NB_PA_W-1:6]);
  endfunction

  function void writable(bit [63:0] vaddr);
    bit [`NB_PA_W-1:0] paddr;
    paddr = golden.paddr_of(vaddr);
    l1d.resident[paddr[`NB_PA_W-1:6]] = 1'b1;
    l1d.writable[paddr[`NB_PA_W-1:6]] = 1'b1;
  endfunction

  // Two loads (one per pipe), their older stores when forwarding, two consumers
  virtual function void build_program();
    bit [63:0] line_a;
    bit [63:0] line_b;
    bit [63:0] out_a;
    bit [63:0] out_b;
    order_strict = cfg.mode == `NB_MODE_TSO;
    for (int r = 0; r < ROUNDS; r++)
      for (int k = 0; k < CASES; k++) begin
        line_a = fresh_line(r % 3, 0) + 64'(8 * (r % 8));
        line_b = fresh_line(r % 3, 1) + 64'(8 * ((r + 3) % 8));
        out_a  = fresh_line((r + 1) % 3, 2);
        out_b  = out_a + 32;
        if (k == CASE_SB) begin
          read_only(line_a);
          read_only(line_b);
        end else begin
          warm_va(line_a);
          warm_va(line_b);
        end
        writable(out_a);
        begin_group();

        // An older load that issues last keeps the stores in the SQ
        if (k == CASE_SQ) begin
          blocker.push_back(add_load(fresh_line((r + 2) % 3, 2) + 16));
          warm_va(program_ops[blocker[$]].vaddr());
        end else blocker.push_back(-1);
        if (k != CASE_HIT) begin
          store_a.push_back(add_store(line_a));
          store_b.push_back(add_store(line_b));
        end else begin
          store_a.push_back(-1);
          store_b.push_back(-1);
        end
        load_a.push_back(add_load(line_a));
        load_b.push_back(add_load(line_b));
        consumer_a.push_back(add_store(out_a));
        consumer_b.push_back(add_store(out_b));
        end_group();
        kind.push_back(k);
      end
  endfunction

  function bit [`NB_LINE_W-1:0] line_of(int index);
    bit [`NB_PA_W-1:0] paddr;
    paddr = golden.paddr_of(program_ops[index].vaddr());
    return paddr[`NB_PA_W-1:6];
  endfunction

  virtual function void start_group(int index);
    released        = 1'b0;
    stores_released = 1'b1;
    release_addr(consumer_a[index], cycle + 2);
    release_addr(consumer_b[index], cycle + 2);
    case (kind[index])
      CASE_HIT: begin
        release_op(load_a[index], cycle + 2);
        release_op(load_b[index], cycle + 2);
        released = 1'b1;
      end
      CASE_SQ: begin
        release_op(store_a[index], cycle + 2);
        release_op(store_b[index], cycle + 3);
      end
      CASE_SB: begin
        held_line[0] = line_of(store_a[index]);
        held_line[1] = line_of(store_b[index]);
        l1d.fill_held[held_line[0]] = 1'b1;
        l1d.fill_held[held_line[1]] = 1'b1;
        stores_released = 1'b0;
        drained_at      = -1;
      end
    endcase
  endfunction

  // Older SB entries are drained before the stores go, so that both stores enter the SB at
  // commit. Their fills are held until the loads are written back, so their entries stay
  // searchable whatever the fill delay.
  function void sb_case_cycle(int index);
    if (!stores_released) begin
      if (halves.size() > 0) drained_at = -1;
      else if (drained_at < 0) drained_at = cycle;
      if (drained_at >= 0 && cycle >= drained_at + SB_SETTLE) begin
        release_op(store_a[index], cycle + 1);
        release_op(store_b[index], cycle + 2);
        stores_released = 1'b1;
      end
    end
    if (wb_at.exists(load_a[index]) && wb_at.exists(load_b[index]) &&
        l1d.fill_held.exists(held_line[0])) begin
      l1d.fill_held.delete(held_line[0]);
      l1d.fill_held.delete(held_line[1]);
    end
  endfunction

  // Forwarded loads go once both stores are where the case wants them
  virtual function void group_cycle(int index, longint t);
    bit [63:0] value;
    if (kind[index] == CASE_SB) sb_case_cycle(index);
    if (!released) begin
      if (kind[index] == CASE_SQ && issued_at.exists(store_b[index]) &&
          cycle >= issued_at[store_b[index]] + 3) begin
        release_op(load_a[index], cycle + 1);
        release_op(load_b[index], cycle + 1);
        release_op(blocker[index], cycle + 1 + TARGET + 2);
        released = 1'b1;
      end
      if (kind[index] == CASE_SB && committed_at.exists(store_b[index])) begin
        release_op(load_a[index], cycle + 4);
        release_op(load_b[index], cycle + 4);
        released = 1'b1;
      end
    end

    // Each consumer issues in the fourth cycle after its load with whatever value it has
    for (int n = 0; n < 2; n++) begin
      int load;
      int consumer;
      load     = (n == 0) ? load_a[index] : load_b[index];
      consumer = (n == 0) ? consumer_a[index] : consumer_b[index];
      if (!issued_at.exists(load) || data_at_of.exists(consumer)) continue;
      if (cycle + 1 != issued_at[load] + TARGET) continue;
      if (!value_of(load, value)) begin
        late_consumers++;
        nb_tb_fail($sformatf("op %0d: consumer in cycle %0d after the load has no value", load,
                             TARGET));
        continue;
      end
      program_ops[consumer].data = value;
      release_data(consumer, cycle + 1);
    end
  endfunction

  function void note_pipe(bit wake, bit [7:0] wake_tag, bit wb, bit cancel, bit [7:0] tag);
    nb_tb_inst inst;
    if (wake) begin
      inst = rob.find(wake_tag);
      if (inst != null && !wake_at.exists(inst.op.index)) wake_at[inst.op.index] = cycle;
    end
    if (wb || cancel) begin
      inst = rob.find(tag);
      if (inst == null) return;
      if (cancel) cancelled[inst.op.index] = 1'b1;
      else if (!wb_at.exists(inst.op.index)) wb_at[inst.op.index] = cycle;
    end
  endfunction

  virtual function void every_cycle();
    if (!traffic) return;
    note_pipe(vif.m_ld0_wake_valid, vif.m_ld0_wake_tag, vif.m_ld0_wb_valid, vif.m_ld0_cancel,
              vif.m_ld0_wb_tag);
    note_pipe(vif.m_ld1_wake_valid, vif.m_ld1_wake_tag, vif.m_ld1_wb_valid, vif.m_ld1_cancel,
              vif.m_ld1_wb_tag);
  endfunction

  virtual task final_check();
    string names[CASES];
    int    load;
    int    worst;
    int    met;

    names = '{"L1D hit", "SQ forward", "SB forward"};
    foreach (kind[g])
      for (int n = 0; n < 2; n++) begin
        load = (n == 0) ? load_a[g] : load_b[g];
        if (!issued_at.exists(load) || !wb_at.exists(load)) begin
          nb_tb_fail($sformatf("op %0d (%s): no issue or writeback seen", load, names[kind[g]]));
          continue;
        end
        if (cancelled.exists(load))
          nb_tb_fail($sformatf("op %0d (%s): cancelled before its writeback", load,
                               names[kind[g]]));
        if (!wake_at.exists(load) || wake_at[load] - issued_at[load] != WAKE_CYCLE)
          nb_tb_fail($sformatf("op %0d (%s): wakeup not in cycle %0d after issue", load,
                               names[kind[g]], WAKE_CYCLE));
        measured[kind[g]].push_back(int'(wb_at[load] - issued_at[load] + 1));
      end

    read_counters();
    for (int k = 0; k < CASES; k++) begin
      worst = 0;
      met   = 0;
      foreach (measured[k][i]) begin
        if (measured[k][i] > worst) worst = measured[k][i];
        if (measured[k][i] == TARGET) met++;
      end
      $display("load-to-use: %s %0d cycles at most, %0d of %0d loads in %0d cycles (target %0d)",
               names[k], worst, met, 2 * ROUNDS, TARGET, TARGET);
      if (met != 2 * ROUNDS)
        nb_tb_fail($sformatf("load-to-use %s: %0d of %0d loads in %0d cycles, worst %0d",
                             names[k], met, 2 * ROUNDS, TARGET, worst));
    end
    $display("load-to-use: forwarding hits SQ %0d, SB %0d", counter_value[`NB_CNT_FWD_SQ],
             counter_value[`NB_CNT_FWD_SB]);
    if (counter_value[`NB_CNT_FWD_SQ] < 2 * ROUNDS)
      nb_tb_fail($sformatf("only %0d SQ forwarding hits", counter_value[`NB_CNT_FWD_SQ]));
    if (counter_value[`NB_CNT_FWD_SB] < 2 * ROUNDS)
      nb_tb_fail($sformatf("only %0d SB forwarding hits", counter_value[`NB_CNT_FWD_SB]));
  endtask

endclass

// ----------------------------------------------------------------------------
// Independent, always-hitting traffic issued oldest first at full width
// ----------------------------------------------------------------------------
class nb_tb_stream extends nb_tb_directed;

  localparam longint WARMUP = 500;

  longint window_cycles;
  int     loads_per_store;
  int     program_loads;
  int     program_stores;

  // Per-cycle commit counts and the measured window
  int     loads_now;
  int     stores_now;
  longint window_start;
  longint window_cycles_seen;
  longint window_loads;
  longint window_stores;
  longint first_commit;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    first_commit = -1;
    window_start = -1;
  endfunction

  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.alloc_every_cycle = 1'b1;
    return 1'b1;
  endfunction

  function void resident_writable(int r);
    bit [`NB_PA_W-1:0] paddr;
    for (int p = 0; p < 3; p++)
      for (int l = 0; l < 64; l++) begin
        paddr = golden.paddr_of(page_va(r, p) + 64'(64 * l));
        l1d.resident[paddr[`NB_PA_W-1:6]] = 1'b1;
        l1d.writable[paddr[`NB_PA_W-1:6]] = 1'b1;
      end
  endfunction

  // Loads read region 0 and stores write region 1, so that no op depends on another
  virtual function void build_program();
    bit [63:0] offset;
    resident_writable(0);
    resident_writable(1);
    for (int i = 0; i < program_loads + program_stores; i++) begin
      offset = 64'($urandom_range(3 * 4096 / 8 - 1)) * 8;
      if (loads_per_store > 0 && i % (loads_per_store + 1) == loads_per_store)
        void'(add_store(page_va(1, 0) + offset));
      else void'(add_load(page_va(0, 0) + offset));
    end
  endfunction

  // The oldest two loads and the oldest store go to the ports in the next cycle
  virtual function void every_cycle();
    int        loads;
    int        stores;
    nb_tb_inst inst;

    if (!traffic) return;
    measure();
    loads_now  = 0;
    stores_now = 0;

    loads  = 0;
    stores = 0;
    foreach (rob.window[i]) begin
      inst = rob.window[i];
      if (loads == 2 && stores == 1) break;
      if (inst.addr_issued) continue;
      if (inst.op.is_load() && loads < 2) begin
        loads++;
        if (!addr_at_of.exists(inst.op.index)) release_op(inst.op.index, cycle + 1);
      end
      if (inst.op.kind == `NB_OP_STORE && stores < 1) begin
        stores++;
        if (!addr_at_of.exists(inst.op.index)) release_op(inst.op.index, cycle + 1);
      end
    end
  endfunction

  virtual function void committed(nb_tb_inst inst);
    if (first_commit < 0) first_commit = cycle;
    if (inst.op.is_load()) loads_now++;
    else if (inst.op.kind == `NB_OP_STORE) stores_now++;
  endfunction

  virtual function void measure();
  endfunction

  function bit in_window();
    if (first_commit < 0) return 1'b0;
    if (window_start < 0) window_start = first_commit + WARMUP;
    return cycle >= window_start && cycle < window_start + window_cycles;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Two loads and one store committed per cycle
// ----------------------------------------------------------------------------
class nb_tb_throughput extends nb_tb_stream;

  localparam longint CYCLES     = 20000;
  localparam int     TARGET_PCT = 95;
  localparam int     SPARE      = 2000;

  longint full_cycles;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    window_cycles   = CYCLES;
    loads_per_store = 2;
    program_loads   = 2 * int'(WARMUP + CYCLES) + SPARE;
    program_stores  = int'(WARMUP + CYCLES) + SPARE / 2;
  endfunction

  virtual function void measure();
    if (!in_window()) return;
    window_cycles_seen++;
    window_loads  += loads_now;
    window_stores += stores_now;
    if (loads_now >= 2 && stores_now >= 1) full_cycles++;
  endfunction

  virtual task final_check();
    read_counters();
    $display("throughput: %0d cycles measured from cycle %0d, %0d loads and %0d stores committed",
             window_cycles_seen, window_start, window_loads, window_stores);
    if (window_cycles_seen > 0)
      $display("throughput: two loads and one store committed in %0d.%0d%% of cycles (target %0d%%), %0d.%02d loads and %0d.%02d stores per cycle",
               full_cycles * 100 / window_cycles_seen, (full_cycles * 1000 / window_cycles_seen) % 10,
               TARGET_PCT, window_loads / window_cycles_seen,
               (window_loads * 100 / window_cycles_seen) % 100, window_stores / window_cycles_seen,
               (window_stores * 100 / window_cycles_seen) % 100);
    if (window_cycles_seen != CYCLES)
      nb_tb_fail($sformatf("throughput: the program ended after %0d of %0d measured cycles",
                           window_cycles_seen, CYCLES));
    else if (full_cycles * 100 < CYCLES * TARGET_PCT)
      nb_tb_fail($sformatf("throughput: two loads and one store committed in %0d of %0d cycles, below %0d%%",
                           full_cycles, CYCLES, TARGET_PCT));
  endtask

endclass

// ----------------------------------------------------------------------------
// Replay-port use under the replay-all filter
// ----------------------------------------------------------------------------
class nb_tb_replay_port extends nb_tb_stream;

  localparam int LOADS      = 8000;
  localparam int TARGET_PCT = 90;

  longint replay_cycles;
  longint committed_loads;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    loads_per_store = 0;
    program_loads   = LOADS;
    program_stores  = 0;
  endfunction

  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.filter = `NB_FILTER_ALL;
    return 1'b1;
  endfunction

  // The steady part runs from the first tenth of the loads committed to the last tenth
  virtual function void measure();
    committed_loads += loads_now;
    if (committed_loads < LOADS / 10 || committed_loads >= LOADS - LOADS / 10) return;
    if (window_start < 0) window_start = cycle;
    window_cycles_seen++;
    window_loads += loads_now;
    if (vif.m_l1rp_req_valid) replay_cycles++;
  endfunction

  virtual task final_check();
    read_counters();
    if (window_cycles_seen == 0) begin
      nb_tb_fail("replay port: no steady part was measured");
      return;
    end
    $display("replay port: %0d cycles measured from cycle %0d, replay reads in %0d.%0d%% of them (target %0d%%)",
             window_cycles_seen, window_start, replay_cycles * 100 / window_cycles_seen,
             (replay_cycles * 1000 / window_cycles_seen) % 10, TARGET_PCT);
    $display("replay port: %0d.%02d loads committed per cycle, %0d replays of %0d committed loads",
             window_loads / window_cycles_seen, (window_loads * 100 / window_cycles_seen) % 100,
             counter_value[`NB_CNT_REPLAY], counter_value[`NB_CNT_LD_COMMIT]);
    if (replay_cycles * 100 < window_cycles_seen * TARGET_PCT)
      nb_tb_fail($sformatf("replay port: replay reads in %0d of %0d steady cycles, below %0d%%",
                           replay_cycles, window_cycles_seen, TARGET_PCT));
  endtask

endclass

// ----------------------------------------------------------------------------
// Replay rates by cause
// ----------------------------------------------------------------------------
class nb_tb_rates;

  static int achk_writes;

  static function string per_mille(longint unsigned count, longint unsigned loads);
    if (loads == 0) return "none";
    return $sformatf("%0d.%0d", count * 1000 / loads, (count * 10000 / loads) % 10);
  endfunction

  // Replays per thousand committed loads, in total and by cause
  static function void print_causes(string prefix, longint unsigned count[`NB_NUM_CNT], bit achk);
    longint unsigned loads;
    loads = count[`NB_CNT_LD_COMMIT];
    $display("%s: per thousand committed loads, %s replays, %s for an unresolved store, %s for an epoch, %s removed by the check",
             prefix, per_mille(count[`NB_CNT_REPLAY], loads),
             per_mille(count[`NB_CNT_REPLAY_UNRES], loads),
             per_mille(count[`NB_CNT_REPLAY_EPOCH], loads),
             per_mille(count[`NB_CNT_CHECK_SAVED], loads));
    $display("%s: address check %s at the end, %0d writes of the check bit in mid-run", prefix,
             nb_tb_pick(achk, "on", "off"), achk_writes);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
typedef class nb_tb_replay_b2b;
typedef class nb_tb_replay_younger;
typedef class nb_tb_replay_miss;
typedef class nb_tb_replay_flush;

class nb_tb_target_tests;

  static function bit owns(string test);
    return test inside {"prog", "prog_rate", "load_to_use", "throughput", "replay_port",
                        "replay_b2b", "replay_younger", "replay_miss", "replay_flush"};
  endfunction

  static function nb_tb_directed create(virtual nb_lsu_if vif, string test);
    case (test)
      "prog":           begin nb_tb_prog_run t = new(vif, 1'b0); return t; end
      "prog_rate":      begin nb_tb_prog_run t = new(vif, 1'b1); return t; end
      "load_to_use":    begin nb_tb_load_to_use t = new(vif); return t; end
      "throughput":     begin nb_tb_throughput t = new(vif); return t; end
      "replay_port":    begin nb_tb_replay_port t = new(vif); return t; end
      "replay_b2b":     begin nb_tb_replay_b2b t = new(vif); return t; end
      "replay_younger": begin nb_tb_replay_younger t = new(vif); return t; end
      "replay_miss":    begin nb_tb_replay_miss t = new(vif); return t; end
      default:          begin nb_tb_replay_flush t = new(vif); return t; end
    endcase
  endfunction

endclass

`include "nb_tb_replay.svh"
`include "directed/nb_tb_directed_achk.svh"
`include "directed/nb_tb_directed_pred.svh"
