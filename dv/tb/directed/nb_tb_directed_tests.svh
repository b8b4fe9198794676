// ============================================================================
// nb_tb_directed_tests.svh : directed tests of the design review cases
// ============================================================================

// ----------------------------------------------------------------------------
// Store buffer refusals: miss, order and busy, all must drain in order
// ----------------------------------------------------------------------------
class nb_tb_dr01 extends nb_tb_directed;

  localparam int ORDER_GROUPS = 12;
  localparam int BUSY_GROUPS  = 8;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    order_check = 1'b1;
  endfunction

  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.l1_fill_delay_max = 30;
    return 1'b1;
  endfunction

  function bit [63:0] word_in(bit [63:0] line);
    return line + 64'(8 * $urandom_range(7));
  endfunction

  virtual function void build_program();
    bit [63:0] missing;
    bit [63:0] resident;
    bit [63:0] other;
    bit [63:0] spare;

    order_strict = cfg.mode == `NB_MODE_TSO;

    // Missing head line, resident line behind it, a third line either way
    for (int g = 0; g < ORDER_GROUPS; g++) begin
      missing  = fresh_line(0, g % 3);
      resident = fresh_line(1, g % 3);
      other    = fresh_line(2, g % 3);
      warm_va(resident);
      if (g % 2) warm_va(other);
      begin_group();
      void'(add_store(word_in(missing)));
      void'(add_store(word_in(resident)));
      void'(add_store(word_in(resident), `NB_SZ_WORD));
      void'(add_store(word_in(other), `NB_SZ_HALF));
      void'(add_store(word_in(missing), `NB_SZ_WORD));
      void'(add_store(word_in(resident)));
      void'(add_load(fresh_line(g % 3, 2)));
      void'(add_load(fresh_line((g + 1) % 3, 2) + 8));
      end_group();
    end

    // Stores to lines that all miss while one MSHR exists
    for (int g = 0; g < BUSY_GROUPS; g++) begin
      begin_group();
      for (int s = 0; s < 6; s++) void'(add_store(word_in(fresh_line(s % 3, (g + s) % 3))));
      spare = fresh_line(g % 3, 2);
      void'(add_load(spare));
      void'(add_store(word_in(spare), `NB_SZ_WORD));
      end_group();
    end
  endfunction

  virtual function void start_group(int index);
    cfg.l1_mshrs = (index < ORDER_GROUPS) ? 16 : 1 + index % 2;
    release_group(index, cycle + 1);
  endfunction

  virtual task final_check();
    if (write_codes[`NB_WRESP_MISS] == 0) nb_tb_fail("no line write was refused for a miss");
    if (write_codes[`NB_WRESP_BUSY] == 0) nb_tb_fail("no line write was refused as busy");
    if (cfg.mode == `NB_MODE_TSO && write_codes[`NB_WRESP_ORDER] == 0)
      nb_tb_fail("no ordered line write was refused for order");
  endtask

endclass

// ----------------------------------------------------------------------------
// Wake events in L1, L2 and L3 of a load that parks on them
// ----------------------------------------------------------------------------
class nb_tb_dr02 extends nb_tb_directed;

  localparam int KIND_WALK       = 0;
  localparam int KIND_WALK_SPLIT = 1;
  localparam int KIND_LEAVE      = 2;
  localparam int KIND_DATA       = 3;
  localparam int KIND_TRAIN      = 4;
  localparam int KIND_PREDICT    = 5;

  localparam bit [63:0] PC_STORE = 64'h8000_4000;
  localparam bit [63:0] PC_LOAD  = 64'h8000_4004;

  int  kind[$];
  int  delay[$];
  int  load_of[$];
  int  store_of[$];
  bit  armed;
  int  training_squashes;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  function void add_case(int case_kind, int case_delay, int load, int store);
    kind.push_back(case_kind);
    delay.push_back(case_delay);
    load_of.push_back(load);
    store_of.push_back(store);
  endfunction

  virtual function void build_program();
    bit [63:0] line;
    int        load;
    int        store;

    // Walk-done before, with and after the miss response
    for (int d = 1; d <= 6; d++) begin
      begin_group();
      load = add_load(fresh_line(d % 3, 2) + 8);
      end_group();
      add_case(KIND_WALK, d, load, -1);
    end

    // Same for the second half of a page-crossing load
    for (int d = 1; d <= 6; d++) begin
      begin_group();
      load = add_load(page_va(d % 3, 1) - 4);
      end_group();
      add_case(KIND_WALK_SPLIT, d, load, -1);
    end

    // Partly covering store leaving the SQ around the load's L1 to L3
    for (int d = 0; d <= 14; d++) begin
      line = fresh_line(d % 3, 0);
      warm_va(line);
      begin_group();
      store = add_store(line + 8, `NB_SZ_WORD);
      load  = add_load(line + 8);
      end_group();
      add_case(KIND_LEAVE, d, load, store);
    end

    // Covering store whose data arrives around the load's L1 to L3
    for (int d = 0; d <= 7; d++) begin
      line = fresh_line(d % 3, 1);
      warm_va(line);
      begin_group();
      store = add_store(line + 16);
      load  = add_load(line + 16, (d % 2) ? `NB_SZ_WORD : `NB_SZ_DOUBLE);
      end_group();
      add_case(KIND_DATA, d, load, store);
    end

    // Mismatches that train the predictor on this store and load
    for (int t = 0; t < 2; t++) begin
      line = fresh_line(t % 3, 1);
      warm_va(line);
      begin_group();
      store = add_store(line, `NB_SZ_DOUBLE, PC_STORE);
      load  = add_load(line, `NB_SZ_DOUBLE, PC_LOAD);
      end_group();
      add_case(KIND_TRAIN, 0, load, store);
    end

    // Predicted store resolving around the load's L1 to L3
    for (int d = -1; d <= 7; d++) begin
      line = fresh_line((d + 3) % 3, 1);
      warm_va(line);
      begin_group();
      store = add_store(line, `NB_SZ_DOUBLE, PC_STORE);
      load  = add_load((d % 2) ? line : line + 32, `NB_SZ_DOUBLE, PC_LOAD);
      end_group();
      add_case(KIND_PREDICT, d, load, store);
    end
  endfunction

  virtual task setup();
    bit [31:0] value;

    // The predictor makes no prediction until its first sweep is over
    repeat (600) @(posedge vif.clk);
    apb.read(nb_tb_apb::REG_PRED_CTRL, value);
    if (value[0] != 1'b1) nb_tb_fail($sformatf("PRED_CTRL reads %h after reset", value));
  endtask

  virtual function void start_group(int index);
    longint start;
    start = cycle + 2;
    armed = 1'b0;
    case (kind[index])
      KIND_WALK, KIND_WALK_SPLIT: release_op(load_of[index], start);
      KIND_LEAVE: begin
        release_op(store_of[index], start);
        release_op(load_of[index], start + delay[index]);
      end
      KIND_DATA: begin
        release_addr(store_of[index], start);
        release_op(load_of[index], start + 1);
        if (delay[index] == 0) release_data(store_of[index], start + 1);
      end
      KIND_TRAIN: begin
        release_data(store_of[index], start);
        release_op(load_of[index], start);
      end
      default: begin
        release_data(store_of[index], start);
        release_op(load_of[index], start + 1);
        if (delay[index] == -1) release_addr(store_of[index], start);
        if (delay[index] == 0) release_addr(store_of[index], start + 1);
      end
    endcase
  endfunction

  virtual function void group_cycle(int index, longint t);
    int        load;
    longint    issue;
    nb_tb_inst inst;
    bit [63:0] vaddr;

    load = load_of[index];

    // A trained load may park on the held store, so the store goes after a while
    if (kind[index] == KIND_TRAIN) begin
      if (issued_at.exists(load) && !addr_at_of.exists(store_of[index])) begin
        inst = live(load);
        if ((inst != null && inst.has_value) || cycle > issued_at[load] + 20)
          release_addr(store_of[index], cycle + 1);
      end
      return;
    end

    if (!issued_at.exists(load) || armed) return;
    armed = 1'b1;
    issue = issued_at[load];
    vaddr = program_ops[load].vaddr();
    case (kind[index])
      KIND_WALK: begin
        tlb.present.delete(vpn_of(vaddr));
        tlb.walk_at = issue + delay[index];
      end
      KIND_WALK_SPLIT: begin
        tlb.present.delete(vpn_of(vaddr) + 1);
        tlb.walk_at = issue + 1 + delay[index];
      end
      KIND_DATA: if (delay[index] > 0) release_data(store_of[index], issue + delay[index]);
      KIND_PREDICT: if (delay[index] > 0) release_addr(store_of[index], issue + delay[index]);
      default: ;
    endcase
  endfunction

  virtual function void squash_seen(nb_tb_inst inst);
    if (group >= 0 && kind[group] == KIND_TRAIN) training_squashes++;
  endfunction

  // Stage of the load (1 to 3 for L1 to L3) in the cycle its wake event happened
  function int event_stage(int index);
    int               load;
    int               store;
    bit [`NB_PA_W-1:0] paddr;
    load  = load_of[index];
    store = store_of[index];
    if (!issued_at.exists(load)) return -99;
    case (kind[index])
      KIND_WALK:       return delay[index];
      KIND_WALK_SPLIT: return delay[index];
      KIND_LEAVE: begin
        paddr = golden.paddr_of(program_ops[store].vaddr());
        if (!line_requested.exists(paddr[`NB_PA_W-1:6])) return -99;
        return int'(line_requested[paddr[`NB_PA_W-1:6]] - 1 - issued_at[load]);
      end
      KIND_DATA:
        return data_sent_at.exists(store) ? int'(data_sent_at[store] + 1 - issued_at[load]) : -99;
      KIND_PREDICT:
        return issued_at.exists(store) ? int'(issued_at[store] + 2 - issued_at[load]) : -99;
      default: return -99;
    endcase
  endfunction

  virtual task final_check();
    string names[6];
    int    hits[6][4];
    int    stage;
    names = '{"walk-done", "walk-done, second half", "store leaving the SQ", "store data",
              "training", "predicted store resolving"};
    foreach (kind[g]) begin
      stage = event_stage(g);
      if (stage >= 1 && stage <= 3) hits[kind[g]][stage]++;
    end
    foreach (names[k])
      if (k != KIND_TRAIN) begin
        $display("%s in L1 %0d, L2 %0d, L3 %0d of a parking load", names[k], hits[k][1],
                 hits[k][2], hits[k][3]);
        for (int s = 1; s <= 3; s++)
          if (hits[k][s] == 0) nb_tb_fail($sformatf("no %s placed in L%0d", names[k], s));
      end

    read_counters();
    $display("parked cycles: DTLB %0d, wait on store %0d, predicted %0d; training squashes %0d",
             counter_value[`NB_CNT_STALL_TLB_MISS], counter_value[`NB_CNT_STALL_WAIT_ST],
             counter_value[`NB_CNT_STALL_PRED], training_squashes);
    if (counter_value[`NB_CNT_STALL_TLB_MISS] == 0) nb_tb_fail("no load parked on a DTLB miss");
    if (counter_value[`NB_CNT_STALL_WAIT_ST] == 0) nb_tb_fail("no load parked on a store");
    if (training_squashes == 0) nb_tb_fail("the training loads never mismatched");
    if (counter_value[`NB_CNT_STALL_PRED] == 0)
      nb_tb_fail("no load parked on a predicted store after training");
  endtask

endclass

// ----------------------------------------------------------------------------
// Mismatching load with a younger store of its value, commit at once
// ----------------------------------------------------------------------------
class nb_tb_dr04 extends nb_tb_directed;

  localparam int LATE_STORE = 0;
  localparam int REMOTE     = 1;
  localparam int REPLAY_ALL = 2;

  localparam int GROUPS[3] = '{12, 6, 6};

  int  older_of[$];
  int  load_of[$];
  int  dependent_of[$];
  int  variant[$];
  bit  armed;
  int  squashes_by_variant[3];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  // Older store (or older load) of the first op, then the load, its copy and two more ops
  virtual function void build_program();
    bit [63:0] target;
    bit [63:0] copy;
    bit [63:0] other;
    int        g;

    g = 0;
    for (int v = 0; v < 3; v++)
      for (int n = 0; n < GROUPS[v]; n++) begin
        target = fresh_line(0, g % 3) + 64'(8 * (g % 8));
        copy   = fresh_line(1, g % 3) + 64'(8 * (g % 8));
        other  = fresh_line(2, g % 3);
        warm_va(target);
        warm_va(copy);
        warm_va(other);
        begin_group();
        case (v)
          LATE_STORE: older_of.push_back(add_store(target));
          REMOTE:     older_of.push_back(add_store(other));
          default:    older_of.push_back(add_load(other + 8));
        endcase
        load_of.push_back(add_load(target));
        dependent_of.push_back(add_store(copy));
        void'(add_load(copy));
        void'(add_store(other + 16, `NB_SZ_WORD));
        end_group();
        variant.push_back(v);
        g++;
      end
  endfunction

  // The predictor would learn to hold the load back
  virtual task setup();
    apb.write(nb_tb_apb::REG_PRED_CTRL, 32'h0);
  endtask

  virtual task body();
    pause_groups(GROUPS[LATE_STORE] + GROUPS[REMOTE]);
    apb.write(nb_tb_apb::REG_FILTER, {30'h0, `NB_FILTER_ALL});
    resume_groups();
    super.body();
  endtask

  virtual function void start_group(int index);
    armed = 1'b0;
    if (variant[index] != REPLAY_ALL) release_data(older_of[index], cycle + 2);
    release_op(load_of[index], cycle + 2);
    release_addr(dependent_of[index], cycle + 2);
    for (int i = dependent_of[index] + 1; i <= group_last[index]; i++) release_op(i, cycle + 3);
  endfunction

  virtual function void group_cycle(int index, longint t);
    bit [63:0] value;
    int        dependent;

    // The dependent store carries whatever value the load last returned
    dependent = dependent_of[index];
    if (!value_of(load_of[index], value)) return;
    program_ops[dependent].data = value;
    if (!data_at_of.exists(dependent)) release_data(dependent, cycle + 1);
    if (armed) return;
    armed = 1'b1;

    // A late older op keeps the load from its check until the value has changed
    if (variant[index] == LATE_STORE) begin
      release_addr(older_of[index], cycle + 1 + index % 4);
      return;
    end
    remote_paddr   = golden.paddr_of(program_ops[load_of[index]].vaddr());
    remote_data    = next_data();
    remote_bytes   = 8;
    remote_pending = 1'b1;
    if (variant[index] == REMOTE) release_addr(older_of[index], cycle + 3);
    else release_op(older_of[index], cycle + 4);
  endfunction

  virtual function void squash_seen(nb_tb_inst inst);
    if (group < 0 || inst.op.index != load_of[group]) return;
    squashes_by_variant[variant[group]]++;
    for (int i = inst.op.index + 1; i <= group_last[group]; i++)
      if (committed_at.exists(i))
        nb_tb_fail($sformatf("op %0d committed in cycle %0d, before the squash of older op %0d",
                             i, committed_at[i], inst.op.index));
  endfunction

  virtual function void committed(nb_tb_inst inst);
    int load;
    if (group < 0 || inst.op.index != dependent_of[group]) return;
    load = load_of[group];
    if (!committed_at.exists(load))
      nb_tb_fail($sformatf("store op %0d committed before the load it depends on", inst.op.index));
    else if (!data_sent.exists(inst.op.index) || data_sent[inst.op.index] != committed_value[load])
      nb_tb_fail($sformatf("store op %0d committed data %h, its load committed %h",
                           inst.op.index, data_sent[inst.op.index], committed_value[load]));
  endfunction

  virtual task final_check();
    string names[3];
    names = '{"late older store", "remote store", "remote store under replay-all"};
    foreach (names[v]) begin
      $display("squashes with a %s: %0d of %0d", names[v], squashes_by_variant[v], GROUPS[v]);
      if (squashes_by_variant[v] == 0)
        nb_tb_fail($sformatf("no load was squashed with a %s", names[v]));
    end
  endtask

endclass

// ----------------------------------------------------------------------------
// Stores that miss the DTLB, whole or in one half
// ----------------------------------------------------------------------------
class nb_tb_dr07 extends nb_tb_directed;

  localparam int KIND_WHOLE  = 0;
  localparam int KIND_SECOND = 1;
  localparam int KIND_FIRST  = 2;

  int        kind[$];
  int        store_of[$];
  int        load_of[$];
  bit [51:0] missing_vpn[$];
  bit        armed;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function void build_program();
    bit [63:0] line;
    bit [63:0] alias_page;
    bit [63:0] second_alias[3];
    bit [63:0] first_alias[3];
    int        store;
    int        load;

    for (int r = 0; r < 3; r++) begin
      first_alias[r]  = synonym(page_va(r, 0));
      second_alias[r] = synonym(page_va(r, 1));
      warm_va(page_va(r, 1) - 64);
      warm_va(page_va(r, 1));
    end

    // Whole store misses, a younger load of the same bytes
    for (int g = 0; g < 6; g++) begin
      line = fresh_line(g % 3, 2);
      warm_va(line);
      alias_page = synonym(page_va(g % 3, 2));
      begin_group();
      store = add_store(line + 8);
      load  = add_load((g % 2) ? alias_page + (line[11:0] + 8) : line + 8);
      end_group();
      kind.push_back(KIND_WHOLE);
      store_of.push_back(store);
      load_of.push_back(load);
      missing_vpn.push_back(vpn_of(line));
    end

    // Page-crossing store whose second half misses, younger loads of that half
    for (int g = 0; g < 8; g++) begin
      begin_group();
      store = add_store(page_va(g % 3, 1) - 4);
      load  = add_load(second_alias[g % 3], `NB_SZ_WORD);
      void'(add_load(second_alias[g % 3]));
      end_group();
      kind.push_back(KIND_SECOND);
      store_of.push_back(store);
      load_of.push_back(load);
      missing_vpn.push_back(vpn_of(page_va(g % 3, 1)));
    end

    // The same with the first half missing
    for (int g = 0; g < 4; g++) begin
      begin_group();
      store = add_store(page_va(g % 3, 1) - 4);
      load  = add_load(first_alias[g % 3] + 64'hFFC, `NB_SZ_WORD);
      void'(add_load(page_va(g % 3, 1), `NB_SZ_WORD));
      end_group();
      kind.push_back(KIND_FIRST);
      store_of.push_back(store);
      load_of.push_back(load);
      missing_vpn.push_back(vpn_of(page_va(g % 3, 0)));
    end
  endfunction

  virtual function void start_group(int index);
    armed = 1'b0;
    release_op(store_of[index], cycle + 2);
  endfunction

  virtual function void group_cycle(int index, longint t);
    longint issue;
    int     wait_cycles;
    if (armed || !issued_at.exists(store_of[index])) return;
    armed       = 1'b1;
    issue       = issued_at[store_of[index]];
    wait_cycles = (kind[index] == KIND_WHOLE) ? 3 + index % 6 : 8 + index % 8;
    tlb.present.delete(missing_vpn[index]);
    tlb.walk_at = issue + wait_cycles;
    for (int i = load_of[index]; i <= group_last[index]; i++)
      release_op(i, issue + 2 + index % 4 + (i - load_of[index]));
  endfunction

  virtual task final_check();
    read_counters();
    $display("squashes %0d, replays %0d, DTLB parked cycles %0d", rob.squashes,
             counter_value[`NB_CNT_REPLAY], counter_value[`NB_CNT_STALL_TLB_MISS]);
    if (tlb.misses == 0) nb_tb_fail("no store missed the DTLB");
  endtask

endclass

// ----------------------------------------------------------------------------
// In-order independent traffic, replays counted
// ----------------------------------------------------------------------------
class nb_tb_in_order extends nb_tb_directed;

  bit  no_reorder;
  int  early_of_store;
  int  early_of_load;
  int  with_store;
  int  pairs;

  function new(virtual nb_lsu_if vif, bit reorder_filter);
    super.new(vif);
    no_reorder = reorder_filter;
  endfunction

  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.filter = no_reorder ? `NB_FILTER_NO_REORD : `NB_FILTER_NUS_NRS;
    return 1'b1;
  endfunction

  // Loads read one region and stores write another, every line resident
  virtual function void build_program();
    bit [1:0]  size;
    bit [63:0] vaddr;
    for (int r = 0; r < 2; r++)
      for (int p = 0; p < 3; p++)
        for (int l = 0; l < 64; l++) warm_va(page_va(r, p) + 64'(64 * l));
    for (int i = 0; i < 1600; i++) begin
      size  = $urandom_range(3);
      vaddr = page_va(0, 0) + 64'($urandom_range(3 * 4096 - 8));
      vaddr = vaddr & ~64'((1 << size) - 1);
      if ($urandom_range(99) < 60) void'(add_load(vaddr, size));
      else void'(add_store(page_va(1, 0) + (vaddr - page_va(0, 0)), size));
    end
  endfunction

  // Oldest ops first, at most what the ports take in one cycle
  virtual function void every_cycle();
    int        loads;
    int        stores;
    nb_tb_inst inst;

    if (!traffic) return;
    foreach (rob.window[i]) begin
      inst = rob.window[i];
      if (issued_at.exists(inst.op.index) && issued_at[inst.op.index] == cycle &&
          inst.op.is_load()) begin
        bit store_after;
        bit load_after;
        bit store_with;
        store_after = 1'b0;
        load_after  = 1'b0;
        store_with  = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (!rob.window[j].addr_issued) begin
            if (rob.window[j].op.is_load()) load_after = 1'b1;
            else store_after = 1'b1;
          end else if (rob.window[j].op.kind == `NB_OP_STORE &&
                       issued_at[rob.window[j].op.index] == cycle)
            store_with = 1'b1;
          else if (rob.window[j].op.is_load() && issued_at[rob.window[j].op.index] == cycle)
            pairs++;
        end
        if (store_after) early_of_store++;
        if (load_after) early_of_load++;
        if (store_with) with_store++;
      end
    end

    loads  = 0;
    stores = 0;
    foreach (rob.window[i]) begin
      inst = rob.window[i];
      if (inst.addr_issued) continue;
      if (inst.op.is_load()) begin
        if (loads == 2) break;
        loads++;
      end else begin
        if (stores == 1) break;
        stores++;
      end
      if (!addr_at_of.exists(inst.op.index)) release_op(inst.op.index, cycle + 1);
    end
  endfunction

  virtual task final_check();
    int unsigned loads;
    int unsigned replays;
    int unsigned bound;
    read_counters();
    loads   = counter_value[`NB_CNT_LD_COMMIT];
    replays = counter_value[`NB_CNT_REPLAY];
    $display("in order: %0d loads, %0d replays, %0d squashes, %0d loads issued with an older store",
             loads, replays, rob.squashes, with_store);
    $display("in order: %0d load pairs issued together, %0d loads ahead of an older store, %0d ahead of an older load",
             pairs, early_of_store, early_of_load);

    // Only a load issued ahead of an older store may be flagged unresolved, and under the
    // no-reorder filter one ahead of an older load is reordered and each replay can mark
    // every younger executed load, so either allows a bound of one LQ per such load.
    if (no_reorder) bound = (early_of_store + early_of_load) * `NB_TB_LQ_DEPTH;
    else bound = early_of_store;
    if (replays > bound)
      nb_tb_fail($sformatf("%0d replays on in-order traffic, at most %0d allowed", replays, bound));
    if (rob.squashes != 0) nb_tb_fail($sformatf("%0d squashes on independent traffic", rob.squashes));
    if (!no_reorder && with_store < 50)
      nb_tb_fail($sformatf("only %0d loads issued together with an older store", with_store));
    if (no_reorder && pairs < 100)
      nb_tb_fail($sformatf("only %0d load pairs issued together", pairs));
  endtask

endclass

// ----------------------------------------------------------------------------
// Allocation in every cycle around bursts of flushes
// ----------------------------------------------------------------------------
class nb_tb_dr14 extends nb_tb_directed;

  int  full_flushes;
  int  close_flushes;
  longint last_flush;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    use_generator = 1'b1;
    last_flush    = -10;
  endfunction

  virtual function bit choose_knobs();
    cfg.alloc_every_cycle = 1'b1;
    return cfg.randomize() with {
      num_ops == 3000;
      alloc_idle_pct == 0;
      issue_delay_max inside {[20 : 40]};
      issue_idle_pct inside {[0 : 10]};
      commit_idle_pct inside {[0 : 10]};
      flush_per_mille == 0;
      gap_max inside {[1 : 2]};
      line_cross_pct inside {[0 : 8]};
    };
  endfunction

  // Quiet stretches fill the queues, then flushes come every few cycles
  virtual function void every_cycle();
    cfg.flush_per_mille = (cycle % 300 < 200) ? 0 : 300;
    if (!vif.s_flush_valid) return;
    if (vif.s_alloc_lq_free == 0 || vif.s_alloc_sq_free == 0) full_flushes++;
    if (cycle - last_flush <= 3) close_flushes++;
    last_flush = cycle;
  endfunction

  virtual task final_check();
    $display("flushes: %0d with a queue full, %0d within three cycles of the one before",
             full_flushes, close_flushes);
    if (full_flushes < 5) nb_tb_fail($sformatf("only %0d flushes with a full queue", full_flushes));
    if (close_flushes < 5)
      nb_tb_fail($sformatf("only %0d flushes close behind another", close_flushes));
  endtask

endclass

// ----------------------------------------------------------------------------
// Reset in mid-traffic, every port offered in the first free cycle
// ----------------------------------------------------------------------------
class nb_tb_reset_first extends nb_tb_directed;

  localparam int RESETS = 4;

  longint released_at;
  int     rises_checked;
  int     issues_offered;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    use_generator = 1'b1;
    released_at   = -10;
  endfunction

  virtual function bit choose_knobs();
    cfg.alloc_every_cycle = 1'b1;
    cfg.reset_count       = RESETS;
    return cfg.randomize() with {
      num_ops inside {[2500 : 3500]};
      alloc_idle_pct == 0;
      issue_delay_max inside {[0 : 2]};
      issue_idle_pct == 0;
      flush_per_mille inside {[0 : 8]};
    };
  endfunction

  // Second cycle after reset: free counts and ready outputs have risen
  virtual function void every_cycle();
    if (cycle == released_at + 1) begin
      rises_checked++;
      if (vif.s_alloc_lq_free != 3'd4 || vif.s_alloc_sq_free != 3'd4)
        nb_tb_fail($sformatf("free counts LQ %0d SQ %0d in the second cycle after reset",
                             vif.s_alloc_lq_free, vif.s_alloc_sq_free));
      if ({vif.s_ld0_ready, vif.s_ld1_ready, vif.s_sta_ready, vif.s_std_ready} != 4'hF)
        nb_tb_fail("a ready output is low in the second cycle after reset");
      if (vif.s_alloc_valid == '0) nb_tb_fail("testbench: nothing allocated after reset");
    end
    if (cycle == released_at + 2 &&
        (vif.s_ld0_valid || vif.s_ld1_valid || vif.s_sta_valid || vif.s_std_valid))
      issues_offered++;
  endfunction

  virtual task body();
    bit [31:0] value;
    longint    reset_at;

    for (int r = 0; r < RESETS; r++) begin
      reset_at = cycle + 300 + $urandom_range(900);
      while (cycle < reset_at && !rob.finished()) @(posedge vif.clk);
      if (rob.finished()) break;
      $display("reset at cycle %0d with %0d ops in flight", cycle, rob.window.size());
      traffic = 1'b0;
      reset_for(1 + $urandom_range(5));

      // First cycle after reset, nothing may be taken
      released_at = cycle;
      vif.s_ld0_valid  = 1'b1;
      vif.s_ld0_tag    = $urandom();
      vif.s_ld0_lq_idx = 0;
      vif.s_ld1_valid  = 1'b1;
      vif.s_ld1_tag    = $urandom();
      vif.s_ld1_lq_idx = 1;
      vif.s_sta_valid  = 1'b1;
      vif.s_sta_tag    = $urandom();
      vif.s_sta_sq_idx = 0;
      vif.s_std_valid  = 1'b1;
      vif.s_std_sq_idx = 0;
      rob.last_commit  = cycle;
      traffic          = 1'b1;

      apb.read(nb_tb_apb::REG_MODE, value, 1'b1);
      if (value != 32'h0) nb_tb_fail($sformatf("MODE reads %h in the first access after reset", value));
      apb.write(nb_tb_apb::REG_MODE, {31'h0, cfg.mode});
      apb.write(nb_tb_apb::REG_FILTER, {30'h0, cfg.filter});
      apb.read(nb_tb_apb::REG_FILTER, value);
      if (value != {30'h0, cfg.filter}) nb_tb_fail($sformatf("FILTER reads %h", value));
      for (int i = 0; i < 200; i++) begin
        apb.read(nb_tb_apb::REG_MODE, value);
        if (value[nb_tb_apb::MODE_ACTIVE] == cfg.mode && !value[nb_tb_apb::MODE_PENDING]) break;
        if (i == 199) nb_tb_fail($sformatf("the mode never took effect after reset, MODE %h", value));
      end
    end
    while (!rob.finished()) @(posedge vif.clk);
  endtask

  virtual task final_check();
    $display("resets: %0d second cycles checked, issue offered in %0d third cycles", rises_checked,
             issues_offered);
    if (rises_checked == 0) nb_tb_fail("no reset was applied under traffic");
    if (issues_offered == 0) nb_tb_fail("no issue was offered in the third cycle after reset");
  endtask

endclass

// ----------------------------------------------------------------------------
// Full window, the youngest op one tag before the head
// ----------------------------------------------------------------------------
class nb_tb_sr3 extends nb_tb_directed;

  localparam int GROUPS  = 6;
  localparam int FILLERS = 100;
  localparam int SKIPPED = 55;

  int  oldest_of[$];
  int  youngest_of[$];
  int  variant[$];
  bit  started;
  bit  checked_tag;
  int  squashed_youngest;
  int  full_windows;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function void build_program();
    bit [63:0] target;
    for (int p = 0; p < 3; p++)
      for (int l = 0; l < 64; l++) begin
        warm_va(page_va(1, p) + 64'(64 * l));
        warm_va(page_va(2, p) + 64'(64 * l));
      end
    for (int g = 0; g < GROUPS; g++) begin
      target = fresh_line(0, g % 3) + 8;
      warm_va(target);
      begin_group();
      oldest_of.push_back(add_store(target));
      for (int f = 0; f < FILLERS; f++) begin
        if (f % 5 < 3) void'(add_load(page_va(1, $urandom_range(2)) + 64'(8 * $urandom_range(511))));
        else void'(add_store(page_va(2, $urandom_range(2)) + 64'(8 * $urandom_range(511))));
      end
      case (g % 3)
        0: youngest_of.push_back(add_store(fresh_line(2, g % 3)));
        1: youngest_of.push_back(add_load(target));
        default: youngest_of.push_back(add_load(fresh_line(1, g % 3)));
      endcase
      variant.push_back(g % 3);
      end_group();
    end
  endfunction

  virtual task setup();
    apb.write(nb_tb_apb::REG_PRED_CTRL, 32'h0);
  endtask

  // The head stays SKIPPED tags behind the oldest memory op
  virtual function void start_group(int index);
    fake_head    = rob.next_tag;
    fake_head_on = 1'b1;
    rob.next_tag = fake_head + 8'(SKIPPED);
    started      = 1'b0;
    checked_tag  = 1'b0;
    for (int i = group_first[index] + 1; i <= group_last[index]; i++) release_op(i, cycle + 2);
  endfunction

  virtual function void group_cycle(int index, longint t);
    nb_tb_inst inst;
    nb_tb_inst youngest;
    bit [7:0]  oldest_tag;
    bit [7:0]  wanted;
    int        remaining;
    bit        all_done;

    if (started || rob.window.size() == 0) return;
    oldest_tag = rob.window[0].tag;

    // Spread the remaining ops so that the last one lands on head - 1
    if (rob.next_op <= group_last[index]) begin
      remaining = group_last[index] - rob.next_op + 1;
      wanted    = oldest_tag + 8'(201 - remaining);
      if (nb_tb_rob::age(wanted, oldest_tag) > nb_tb_rob::age(rob.next_tag, oldest_tag))
        rob.next_tag = wanted;
      return;
    end

    youngest = live(youngest_of[index]);
    if (youngest != null && !checked_tag) begin
      checked_tag = 1'b1;
      if (8'(youngest.tag - fake_head) != 8'd255)
        nb_tb_fail($sformatf("testbench: youngest tag %h with head %h", youngest.tag, fake_head));
    end

    all_done = 1'b1;
    foreach (rob.window[i]) begin
      inst = rob.window[i];
      if (inst.op.index == oldest_of[index]) continue;
      if (!inst.addr_issued) all_done = 1'b0;
      if (inst.op.uses_store_port() && !inst.data_issued) all_done = 1'b0;
      if (inst.op.is_load() && !inst.has_value) all_done = 1'b0;
    end
    if (!all_done) return;
    full_windows++;
    started      = 1'b1;
    fake_head_on = 1'b0;
    release_op(oldest_of[index], cycle + 2);
  endfunction

  virtual function void squash_seen(nb_tb_inst inst);
    if (group >= 0 && variant[group] == 1 && inst.op.index == youngest_of[group])
      squashed_youngest++;
  endfunction

  virtual task final_check();
    $display("full windows %0d, youngest loads squashed %0d", full_windows, squashed_youngest);
    if (full_windows != GROUPS) nb_tb_fail($sformatf("only %0d full windows built", full_windows));
    if (squashed_youngest != GROUPS / 3)
      nb_tb_fail($sformatf("%0d of %0d youngest loads were squashed", squashed_youngest, GROUPS / 3));
  endtask

endclass

// ----------------------------------------------------------------------------
// Mode changes under steady traffic
// ----------------------------------------------------------------------------
class nb_tb_sr5 extends nb_tb_directed;

  localparam int ROUNDS = 5;
  localparam int BOUND  = 3000;

  bit     pending_check;
  longint pending_from;
  int     pending_cycles;
  int     changes;
  int     cancels;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    use_generator = 1'b1;
  endfunction

  virtual function bit choose_knobs();
    return cfg.randomize() with {
      num_ops == 5000;
      alloc_idle_pct inside {[0 : 10]};
      issue_delay_max inside {[0 : 8]};
      flush_per_mille inside {[0 : 8]};
      l1_fill_delay_max inside {[2 : 30]};
    };
  endfunction

  // Neither count may offer room while the change waits for ops still held
  virtual function void every_cycle();
    if (!pending_check || cycle < pending_from) return;
    if (rob.window.size() == 0) begin
      pending_check = 1'b0;
      return;
    end
    pending_cycles++;
    if (vif.s_alloc_lq_free != 0 || vif.s_alloc_sq_free != 0)
      nb_tb_fail($sformatf("free counts LQ %0d SQ %0d while a mode change is pending",
                           vif.s_alloc_lq_free, vif.s_alloc_sq_free));
  endfunction

  task wait_mode(bit mode, longint written);
    bit [31:0] value;
    forever begin
      apb.read(nb_tb_apb::REG_MODE, value);
      if (value[nb_tb_apb::MODE_ACTIVE] == mode && !value[nb_tb_apb::MODE_PENDING]) break;
      if (cycle - written > BOUND) begin
        nb_tb_fail($sformatf("mode change not in force %0d cycles after the write, MODE %h",
                             BOUND, value));
        break;
      end
    end
    pending_check = 1'b0;
  endtask

  virtual task body();
    bit [31:0] value;
    bit        active;
    longint    written;
    longint    wait_until;

    for (int r = 0; r < ROUNDS; r++) begin
      wait_until = cycle + 300 + $urandom_range(500);
      while (cycle < wait_until && !rob.finished()) @(posedge vif.clk);
      if (rob.finished()) break;
      apb.read(nb_tb_apb::REG_MODE, value);
      active = value[nb_tb_apb::MODE_ACTIVE];

      apb.write(nb_tb_apb::REG_MODE, {31'h0, !active});
      written       = cycle;
      pending_from  = cycle + 1;
      pending_check = rob.window.size() > 0;

      // One round takes the request back before the queues drain
      if (r == 2 && pending_check) begin
        apb.write(nb_tb_apb::REG_MODE, {31'h0, active});
        pending_check = 1'b0;
        apb.read(nb_tb_apb::REG_MODE, value);
        if (value[nb_tb_apb::MODE_ACTIVE] != active || value[nb_tb_apb::MODE_PENDING])
          nb_tb_fail($sformatf("MODE reads %h after the change was taken back", value));
        cancels++;
        continue;
      end

      wait_mode(!active, written);
      $display("mode %s in force %0d cycles after the write", !active ? "tso" : "rvwmo",
               cycle - written);
      changes++;
    end
    while (!rob.finished()) @(posedge vif.clk);
  endtask

  virtual task final_check();
    $display("mode changes %0d, taken back %0d, %0d pending cycles checked", changes, cancels,
             pending_cycles);
    if (changes < 2) nb_tb_fail($sformatf("only %0d mode changes made", changes));
    if (pending_cycles == 0) nb_tb_fail("no cycle with a pending change was checked");
  endtask

endclass

// ----------------------------------------------------------------------------
// LR, SC and AMO to an IO page, on every AGU that carries them
// ----------------------------------------------------------------------------
class nb_tb_io_atomic extends nb_tb_directed;

  localparam int ROUNDS = 9;

  bit [`NB_PA_W-13:0] io_ppn;
  int                 io_ops[$];
  int                 lr_on_pipe[2];
  int                 sc_faults;
  int                 amo_faults;
  bit                 ld_req_seen[2];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  function bit [63:0] io_word(bit [1:0] size);
    return gen.io_page + {$urandom_range(3), 6'h0} + ($urandom_range(63) & ~((1 << size) - 1));
  endfunction

  function int add_io_atomic(bit [2:0] kind, bit [7:0] func = 8'h00);
    bit [1:0] size;
    int       index;
    size                     = $urandom_range(1) ? `NB_SZ_DOUBLE : `NB_SZ_WORD;
    index                    = add_op(kind, io_word(size), size, 0, size == `NB_SZ_WORD);
    program_ops[index].func  = func;
    program_ops[index].aq    = $urandom_range(1);
    program_ops[index].rl    = $urandom_range(1);
    if (!program_ops[index].fault)
      $fatal(1, "testbench: %s on the IO page expects no fault", program_ops[index].describe());
    io_ops.push_back(index);
    return index;
  endfunction

  virtual function void build_program();
    bit [63:0] line;

    io_ppn = gen.pagemap.pages[gen.io_page[63:12]].ppn;
    for (int r = 0; r < ROUNDS; r++) begin
      // LR alone, so pipe 0 takes it
      begin_group();
      void'(add_io_atomic(`NB_OP_LR));
      end_group();

      // LR beside an older load, so the pair usually splits over both pipes
      line = fresh_line(r % 3, 0);
      warm_va(line);
      begin_group();
      void'(add_load(line));
      void'(add_io_atomic(`NB_OP_LR));
      void'(add_load(line + 8));
      end_group();

      // SC and AMO on the store-address AGU, younger ops behind the trap
      line = fresh_line(r % 3, 1);
      warm_va(line);
      begin_group();
      void'(add_store(line));
      void'(add_io_atomic(`NB_OP_SC));
      void'(add_load(line));
      end_group();

      begin_group();
      void'(add_io_atomic(`NB_OP_AMO, 8'(r % (`NB_AMO_MAXU + 1))));
      void'(add_store(line + 16));
      end_group();

      begin_group();
      void'(add_load(line));
      void'(add_io_atomic(`NB_OP_AMO, 8'((r + 4) % (`NB_AMO_MAXU + 1))));
      void'(add_io_atomic(`NB_OP_SC));
      end_group();
    end
  endfunction

  virtual function void start_group(int index);
    release_group(index, cycle + 1);
  endfunction

  // No request of any port may reach the IO page
  virtual function void every_cycle();
    bit                 ld_req[2];
    bit                 ld_kill[2];
    bit [`NB_PA_W-13:0] ld_ppn[2];
    bit [`NB_PA_W-1:0]  line_pa;

    ld_req[0]  = vif.m_l1ld0_req_valid;
    ld_req[1]  = vif.m_l1ld1_req_valid;
    ld_kill[0] = vif.m_l1ld0_tag_kill;
    ld_kill[1] = vif.m_l1ld1_tag_kill;
    ld_ppn[0]  = vif.m_l1ld0_tag_ppn;
    ld_ppn[1]  = vif.m_l1ld1_tag_ppn;
    for (int p = 0; p < 2; p++) begin
      if (ld_req_seen[p] && !ld_kill[p] && ld_ppn[p] == io_ppn)
        nb_tb_fail($sformatf("load read port %0d: request to the IO page not killed", p));
      ld_req_seen[p] = ld_req[p];
    end
    if (vif.m_l1rp_req_valid && vif.m_l1rp_req_addr[`NB_PA_W-1:12] == io_ppn)
      nb_tb_fail($sformatf("replay read port: kind %0d request to the IO page at %h",
                           vif.m_l1rp_req_kind, vif.m_l1rp_req_addr));
    line_pa = {vif.m_l1wr_req_line, 6'h0};
    if (vif.m_l1wr_req_valid && line_pa[`NB_PA_W-1:12] == io_ppn)
      nb_tb_fail($sformatf("line-write port: write to the IO page line %h", vif.m_l1wr_req_line));
  endfunction

  // The reference model already checked cause, address and the oldest-fault register
  virtual function void committed(nb_tb_inst inst);
    if (!(inst.op.index inside {io_ops})) return;
    if (!inst.op.fault)
      nb_tb_fail($sformatf("%s on the IO page committed without a fault", inst.op.describe()));
    case (inst.op.kind)
      `NB_OP_LR:  lr_on_pipe[inst.pipe]++;
      `NB_OP_SC:  sc_faults++;
      default:    amo_faults++;
    endcase
  endfunction

  virtual task final_check();
    $display("IO-page faults: LR on pipe 0 %0d, on pipe 1 %0d, SC %0d, AMO %0d", lr_on_pipe[0],
             lr_on_pipe[1], sc_faults, amo_faults);
    if (lr_on_pipe[0] == 0) nb_tb_fail("no faulting LR was taken by load pipe 0");
    if (lr_on_pipe[1] == 0) nb_tb_fail("no faulting LR was taken by load pipe 1");
    if (sc_faults == 0) nb_tb_fail("no SC faulted on the IO page");
    if (amo_faults == 0) nb_tb_fail("no AMO faulted on the IO page");
    if (rob.traps < io_ops.size())
      nb_tb_fail($sformatf("%0d traps for %0d IO-page atomics", rob.traps, io_ops.size()));
  endtask

endclass
