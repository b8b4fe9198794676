// ============================================================================
// nb_tb_directed_achk.svh : address check of the unresolved flag
// ============================================================================

// ----------------------------------------------------------------------------
// Each case runs once with the check off and once with it on
// ----------------------------------------------------------------------------
class nb_tb_achk_base extends nb_tb_replay_base;

  localparam int BASE   = 4;
  localparam int LATE   = 11;
  localparam int PHASES = 2;

  // Release times of each op, in cycles after its group starts
  int              addr_offset[int];
  int              data_offset[int];

  // Groups of the check-off phase come first
  int              phase_first_group;
  bit [31:0]       phase_base[`NB_NUM_CNT];
  longint unsigned phase_count[PHASES][`NB_NUM_CNT];
  string           counter_name[`NB_NUM_CNT];
  int              lines_taken;
  bit              toggled;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    counter_name[`NB_CNT_LD_COMMIT]    = "LD_COMMIT";
    counter_name[`NB_CNT_REPLAY]       = "REPLAY";
    counter_name[`NB_CNT_SQUASH_UNRES] = "SQUASH_UNRES";
    counter_name[`NB_CNT_SQUASH_EPOCH] = "SQUASH_EPOCH";
    counter_name[`NB_CNT_SQUASH_BOTH]  = "SQUASH_BOTH";
    counter_name[`NB_CNT_FWD_SQ]       = "FWD_SQ";
    counter_name[`NB_CNT_STALL_PRED]   = "STALL_PRED";
    counter_name[`NB_CNT_REPLAY_UNRES] = "REPLAY_UNRES";
    counter_name[`NB_CNT_REPLAY_EPOCH] = "REPLAY_EPOCH";
    counter_name[`NB_CNT_CHECK_SAVED]  = "CHECK_SAVED";
  endfunction

  // --------------------------------------------------------------------------
  // Program building
  // --------------------------------------------------------------------------
  virtual function void build_case(int phase);
  endfunction

  virtual function void build_program();
    build_case(0);
    phase_first_group = group_first.size();
    build_case(1);
  endfunction

  // A warm line not used before, spread over the nine pages of the map
  function bit [63:0] new_line();
    bit [63:0] vaddr;
    vaddr = fresh_line(lines_taken % 3, (lines_taken / 3) % 3);
    lines_taken++;
    warm_va(vaddr);
    warm_va(vaddr + 64);
    return vaddr;
  endfunction

  function int timed_load(bit [63:0] vaddr, bit [1:0] size, int at, bit [63:0] pc = 0);
    int index;
    index = add_op(`NB_OP_LOAD, vaddr, size, pc, 1'b0);
    addr_offset[index] = at;
    return index;
  endfunction

  function int timed_store(bit [63:0] vaddr, bit [1:0] size, int addr_at, int data_at = 1,
                           bit [63:0] pc = 0);
    int index;
    index = add_store(vaddr, size, pc);
    addr_offset[index] = addr_at;
    data_offset[index] = data_at;
    return index;
  endfunction

  function int fence_tso();
    int index;
    index = add_op(`NB_OP_FENCE_TSO, 64'h0, `NB_SZ_DOUBLE);
    program_ops[index].func = 8'h33;
    addr_offset[index]      = 1;
    data_offset[index]      = 1;
    return index;
  endfunction

  virtual function void start_group(int index);
    for (int i = group_first[index]; i <= group_last[index]; i++) begin
      if (addr_offset.exists(i)) release_addr(i, cycle + addr_offset[i]);
      if (data_offset.exists(i)) release_data(i, cycle + data_offset[i]);
    end
  endfunction

  function int phase_of_group();
    return (group >= phase_first_group) ? 1 : 0;
  endfunction

  // --------------------------------------------------------------------------
  // Check bit and phases
  // --------------------------------------------------------------------------
  task set_check(bit on);
    bit [31:0] value;
    $display("%s: check %s from cycle %0d", cfg.test_name, nb_tb_pick(on, "on", "off"), cycle);
    cfg.achk = on;
    apb.write(nb_tb_apb::REG_FILTER, cfg.filter_word());
    apb.read(nb_tb_apb::REG_FILTER, value);
    if (value != cfg.filter_word())
      nb_tb_fail($sformatf("FILTER reads %h after a write of %h", value, cfg.filter_word()));
  endtask

  virtual task phase_start(int phase);
  endtask

  virtual task phase_end(int phase);
  endtask

  virtual task body();
    phase_start(0);
    pause_groups(phase_first_group);
    phase_end(0);
    read_counters();
    for (int i = 0; i < `NB_NUM_CNT; i++) phase_count[0][i] = counter_value[i];
    set_check(1'b1);
    read_counters();
    phase_base = counter_value;
    phase_start(1);
    resume_groups();
    while (!groups_done) @(posedge vif.clk);
    phase_end(1);
  endtask

  // --------------------------------------------------------------------------
  // Counter expectations
  // --------------------------------------------------------------------------
  function void expect_count(int phase, int counter, longint lo, longint hi);
    longint unsigned value;
    string           range;
    value = phase_count[phase][counter];
    if (value >= lo && value <= hi) return;
    if (lo == hi) range = $sformatf("%0d", lo);
    else if (hi == FAR) range = $sformatf("at least %0d", lo);
    else range = $sformatf("%0d to %0d", lo, hi);
    nb_tb_fail($sformatf("%s, check %s: %s counted %0d, expected %s", cfg.test_name,
                         nb_tb_pick(phase == 1, "on", "off"), counter_name[counter], value,
                         range));
  endfunction

  function void expect_exact(int phase, int counter, longint value);
    expect_count(phase, counter, value, value);
  endfunction

  virtual function void expectations();
  endfunction

  virtual task final_check();
    string line;
    read_counters();
    for (int i = 0; i < `NB_NUM_CNT; i++) phase_count[1][i] = counter_value[i] - phase_base[i];
    for (int p = 0; p < PHASES; p++) begin
      line = "";
      foreach (counter_name[i])
        if (counter_name[i] != "")
          line = {line, $sformatf(" %s %0d", counter_name[i], phase_count[p][i])};
      $display("%s: check %s:%s", cfg.test_name, nb_tb_pick(p == 1, "on", "off"), line);
    end

    // Causes that the cases never give
    for (int p = 0; p < PHASES; p++) begin
      expect_exact(p, `NB_CNT_REPLAY_EPOCH, 0);
      expect_exact(p, `NB_CNT_SQUASH_EPOCH, 0);
    end
    if (!toggled) expect_exact(0, `NB_CNT_CHECK_SAVED, 0);
    expectations();
  endtask

endclass

// ----------------------------------------------------------------------------
// A load bypasses an unresolved store to another granule of its line
// ----------------------------------------------------------------------------
// The granules differ in one address bit, so no fold of the granule address
// can give them one table entry.
class nb_tb_achk_granule extends nb_tb_achk_base;

  localparam int GROUPS = 4;
  localparam int LOADS  = 3;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function void build_case(int phase);
    bit [63:0] line;
    int        granule;
    for (int g = 0; g < GROUPS; g++) begin
      line    = new_line();
      granule = (g + 3 * phase) % 8;
      begin_group();
      void'(timed_store(line + 64'(8 * granule), `NB_SZ_DOUBLE, BASE + LATE));
      for (int l = 0; l < LOADS; l++)
        void'(timed_load(line + 64'(8 * (granule ^ (1 << l))), `NB_SZ_DOUBLE, BASE + l / 2));
      end_group();
    end
  endfunction

  virtual function void expectations();
    expect_exact(0, `NB_CNT_REPLAY_UNRES, GROUPS * LOADS);
    expect_exact(0, `NB_CNT_REPLAY, GROUPS * LOADS);
    expect_exact(1, `NB_CNT_REPLAY_UNRES, 0);
    expect_exact(1, `NB_CNT_REPLAY, 0);
    expect_exact(1, `NB_CNT_CHECK_SAVED, GROUPS * LOADS);
    for (int p = 0; p < PHASES; p++) expect_exact(p, `NB_CNT_SQUASH_UNRES, 0);
  endfunction

endclass

// ----------------------------------------------------------------------------
// A load bypasses an unresolved store to other bytes of its own granule
// ----------------------------------------------------------------------------
class nb_tb_achk_same_granule extends nb_tb_achk_base;

  localparam int GROUPS = 4;
  localparam int LOADS  = 3;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function void build_case(int phase);
    bit [63:0] granule;
    for (int g = 0; g < GROUPS; g++) begin
      granule = new_line() + 64'(8 * ((g + phase) % 8));
      begin_group();
      void'(timed_store(granule, `NB_SZ_WORD, BASE + LATE));
      void'(timed_load(granule + 4, `NB_SZ_WORD, BASE));
      void'(timed_load(granule + 6, `NB_SZ_HALF, BASE));
      void'(timed_load(granule + 5, `NB_SZ_BYTE, BASE + 1));
      end_group();
    end
  endfunction

  // Only a load first in the check window compares bytes, and the loads of a group share
  // their SQ position, so at most the oldest of each group passes on its bytes
  virtual function void expectations();
    for (int p = 0; p < PHASES; p++) expect_exact(p, `NB_CNT_SQUASH_UNRES, 0);
    expect_exact(0, `NB_CNT_REPLAY_UNRES, GROUPS * LOADS);
    expect_count(1, `NB_CNT_REPLAY_UNRES, GROUPS * (LOADS - 1), GROUPS * LOADS);
    expect_count(1, `NB_CNT_CHECK_SAVED, 0, GROUPS);
    if (phase_count[1][`NB_CNT_REPLAY_UNRES] + phase_count[1][`NB_CNT_CHECK_SAVED] != GROUPS * LOADS)
      nb_tb_fail($sformatf("achk_same_granule, check on: %0d replays and %0d saves of %0d flagged loads",
                           phase_count[1][`NB_CNT_REPLAY_UNRES],
                           phase_count[1][`NB_CNT_CHECK_SAVED], GROUPS * LOADS));
  endfunction

endclass

// ----------------------------------------------------------------------------
// Overlap: squash, and the next instance waits on the predicted store
// ----------------------------------------------------------------------------
class nb_tb_achk_overlap extends nb_tb_achk_base;

  localparam int     PAIRS      = 2;
  localparam longint SWEEP_WAIT = 600;
  localparam bit [63:0] PC_BASE = 64'h8010_0000;

  int train_load[$];
  int next_load[$];
  int next_store[$];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  // The predictor stays on, and its sweep after reset must end before the first case
  virtual task setup();
    apb.write(nb_tb_apb::REG_PRED_CTRL, 32'h1);
    repeat (SWEEP_WAIT) @(posedge vif.clk);
  endtask

  virtual function void build_case(int phase);
    bit [63:0] store_pc;
    bit [63:0] load_pc;
    bit [63:0] vaddr;
    for (int p = 0; p < PAIRS; p++) begin
      store_pc = PC_BASE + 64'(64 * (PAIRS * phase + p));
      load_pc  = store_pc + 4;
      vaddr    = new_line() + 64'(8 * p);
      begin_group();
      void'(timed_store(vaddr, `NB_SZ_DOUBLE, BASE + LATE, 1, store_pc));
      train_load.push_back(timed_load(vaddr, `NB_SZ_DOUBLE, BASE, load_pc));
      end_group();
      vaddr = new_line() + 64'(8 * p);
      begin_group();
      next_store.push_back(timed_store(vaddr, `NB_SZ_DOUBLE, BASE + LATE, 1, store_pc));
      next_load.push_back(timed_load(vaddr, `NB_SZ_DOUBLE, BASE, load_pc));
      end_group();
    end
  endfunction

  virtual function void expectations();
    for (int p = 0; p < PHASES; p++) begin
      expect_exact(p, `NB_CNT_SQUASH_UNRES, PAIRS);
      expect_exact(p, `NB_CNT_REPLAY_UNRES, PAIRS);
      expect_count(p, `NB_CNT_STALL_PRED, PAIRS, FAR);
    end
    expect_exact(1, `NB_CNT_CHECK_SAVED, 0);
    foreach (next_load[i])
      if (squash_at.exists(next_load[i]))
        nb_tb_fail($sformatf("op %0d squashed again after its store set was trained",
                             next_load[i]));
  endfunction

endclass

// ----------------------------------------------------------------------------
// Forwarding loads with an unresolved store older or younger than the forwarding one
// ----------------------------------------------------------------------------
class nb_tb_achk_forward extends nb_tb_achk_base;

  localparam int EACH = 2;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  // Older unresolved store to the same bytes, then a younger one to other bytes of the
  // granule, then a younger one to the same bytes. An older load issued last keeps the
  // forwarding store from committing, so that it stays in the SQ.
  virtual function void build_case(int phase);
    bit [63:0] vaddr;
    for (int k = 0; k < 3; k++)
      for (int n = 0; n < EACH; n++) begin
        vaddr = new_line() + 64'(8 * ((n + 2 * phase) % 8));
        begin_group();
        void'(timed_load(new_line() + 64'(8 * n), `NB_SZ_DOUBLE, BASE + LATE + 2));
        case (k)
          0: begin
            void'(timed_store(vaddr, `NB_SZ_DOUBLE, BASE + LATE));
            void'(timed_store(vaddr, `NB_SZ_DOUBLE, BASE));
            void'(timed_load(vaddr, `NB_SZ_DOUBLE, BASE + 3));
          end
          1: begin
            void'(timed_store(vaddr, `NB_SZ_WORD, BASE));
            void'(timed_store(vaddr + 4, `NB_SZ_WORD, BASE + LATE));
            void'(timed_load(vaddr, `NB_SZ_WORD, BASE + 3));
          end
          default: begin
            void'(timed_store(vaddr, `NB_SZ_DOUBLE, BASE));
            void'(timed_store(vaddr, `NB_SZ_DOUBLE, BASE + LATE));
            void'(timed_load(vaddr, `NB_SZ_DOUBLE, BASE + 3));
          end
        endcase
        end_group();
      end
  endfunction

  virtual function void expectations();
    expect_exact(0, `NB_CNT_REPLAY_UNRES, 3 * EACH);
    expect_exact(1, `NB_CNT_REPLAY_UNRES, 2 * EACH);
    expect_exact(1, `NB_CNT_CHECK_SAVED, EACH);
    for (int p = 0; p < PHASES; p++) begin
      expect_exact(p, `NB_CNT_SQUASH_UNRES, EACH);
      expect_count(p, `NB_CNT_FWD_SQ, 3 * EACH, FAR);
    end
  endfunction

endclass

// ----------------------------------------------------------------------------
// FENCE.TSO ahead of two stores to one address, the second one late
// ----------------------------------------------------------------------------
class nb_tb_achk_dr15 extends nb_tb_achk_base;

  localparam int GROUPS = 3;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function void build_case(int phase);
    bit [63:0] vaddr;
    for (int g = 0; g < GROUPS; g++) begin
      vaddr = new_line() + 64'(8 * g);
      begin_group();
      void'(fence_tso());
      void'(timed_store(vaddr, `NB_SZ_DOUBLE, BASE));
      void'(timed_store(vaddr, `NB_SZ_DOUBLE, BASE + LATE + 3 * g));
      void'(timed_load(vaddr, `NB_SZ_DOUBLE, BASE + 3));
      end_group();
    end
  endfunction

  virtual function void expectations();
    for (int p = 0; p < PHASES; p++) begin
      expect_exact(p, `NB_CNT_REPLAY_UNRES, GROUPS);
      expect_exact(p, `NB_CNT_SQUASH_UNRES, GROUPS);
    end
    expect_exact(1, `NB_CNT_CHECK_SAVED, 0);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Issue-time offsets between a store and a load, as seen at the ports
// ----------------------------------------------------------------------------
class nb_tb_achk_timed extends nb_tb_achk_base;

  int pair_store[$];
  int pair_load[$];
  int wanted_offset;
  int offsets_seen[int];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function void expectations();
    string text;
    foreach (pair_store[i])
      if (issued_at.exists(pair_store[i]) && issued_at.exists(pair_load[i])) begin
        int offset;
        offset = int'(issued_at[pair_store[i]] - issued_at[pair_load[i]]);
        if (!offsets_seen.exists(offset)) offsets_seen[offset] = 0;
        offsets_seen[offset]++;
      end
    text = "";
    foreach (offsets_seen[o]) text = {text, $sformatf(" %0d (x%0d)", o, offsets_seen[o])};
    $display("%s: store issue minus load issue:%s", cfg.test_name, text);
    if (!offsets_seen.exists(wanted_offset))
      nb_tb_fail($sformatf("%s: no store issued %0d cycles after its load", cfg.test_name,
                           wanted_offset));
  endfunction

endclass

// ----------------------------------------------------------------------------
// Split load whose halves see the unresolved store differently
// ----------------------------------------------------------------------------
class nb_tb_achk_dr16 extends nb_tb_achk_timed;

  localparam int LATE_GROUPS = 2;
  localparam int STEPS       = 4;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    wanted_offset = 1;
  endfunction

  // sw X+60 (late or just after the load), sw X+64, then ld X+60 across the line
  virtual function void build_case(int phase);
    bit [63:0] line;
    int        store_at;
    for (int g = 0; g < LATE_GROUPS + STEPS; g++) begin
      line     = new_line();
      store_at = (g < LATE_GROUPS) ? BASE + LATE : BASE + g - LATE_GROUPS;
      begin_group();
      pair_store.push_back(timed_store(line + 60, `NB_SZ_WORD, store_at));
      void'(timed_store(line + 64, `NB_SZ_WORD, BASE - 2));
      pair_load.push_back(timed_load(line + 60, `NB_SZ_DOUBLE, BASE));
      end_group();
    end
  endfunction

  virtual function void expectations();
    super.expectations();
    for (int p = 0; p < PHASES; p++) begin
      expect_count(p, `NB_CNT_SQUASH_UNRES, LATE_GROUPS, LATE_GROUPS + STEPS);
      expect_count(p, `NB_CNT_REPLAY_UNRES, LATE_GROUPS, LATE_GROUPS + STEPS);
    end
    expect_exact(1, `NB_CNT_CHECK_SAVED, 0);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Split store and a younger load of its second line issued together
// ----------------------------------------------------------------------------
class nb_tb_achk_dr19 extends nb_tb_achk_timed;

  int load_steps[$];
  int early;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    wanted_offset = 0;
    load_steps    = '{-1, 0, 0, 1, 2};
    early         = 3;
  endfunction

  // sd X+60 and lw X+64, the load issued one cycle before, with or after the store
  virtual function void build_case(int phase);
    bit [63:0] line;
    foreach (load_steps[g]) begin
      line = new_line();
      begin_group();
      pair_store.push_back(timed_store(line + 60, `NB_SZ_DOUBLE, BASE + 1));
      pair_load.push_back(timed_load(line + 64, `NB_SZ_WORD, BASE + 1 + load_steps[g]));
      end_group();
    end
  endfunction

  virtual function void expectations();
    super.expectations();
    for (int p = 0; p < PHASES; p++) begin
      expect_count(p, `NB_CNT_SQUASH_UNRES, early, load_steps.size());
      expect_count(p, `NB_CNT_REPLAY_UNRES, early, load_steps.size());
    end
    expect_exact(1, `NB_CNT_CHECK_SAVED, 0);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Sequence number wrap with flagged loads in the pipes and in the queue
// ----------------------------------------------------------------------------
// The number of an SQ entry is its count among the SQ entries that left since
// reset. No op here is flushed or faults, so that count is the position of the
// op among the SQ ops of the program. Each round puts the late store that a
// stale load overlaps on the last number before the wrap, so the entry it writes
// is cleared in the cycle it is written.
class nb_tb_achk_wrap extends nb_tb_achk_base;

`ifdef NB_TB_SEQ_W
  localparam int SEQ_W = `NB_TB_SEQ_W;
`else
  localparam int SEQ_W = `NB_SEQ_W;
`endif
  localparam int NUMBERS     = 1 << SEQ_W;
  localparam int ROUNDS      = 2;
  localparam int FLAGGED     = 24;
  localparam int WRAP_AT     = 20;
  localparam int LATE_SECOND = 48;

  int        sq_ops;
  int        wrap_store[$];
  int        flagged_of[$][$];
  int        stale_of[$];
  bit [63:0] scratch;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  function void count_sq(int index);
    if (program_ops[index].takes_sq()) sq_ops++;
  endfunction

  virtual function void build_case(int phase);
    int        padding;
    int        loads[$];
    bit [63:0] stale;
    bit [63:0] other;
    if (SEQ_W > 10) begin
      $display("achk_wrap: sequence width %0d", SEQ_W);
      return;
    end
    if (scratch == 0) scratch = new_line();
    for (int r = 0; r < ROUNDS; r++) begin

      // Resolved stores up to the number before the wrap
      padding = (NUMBERS - 1 - sq_ops % NUMBERS) % NUMBERS;
      if (padding > 0) begin
        begin_group();
        for (int i = 0; i < padding; i++)
          count_sq(timed_store(scratch + 64'(8 * (i % 8)), `NB_SZ_DOUBLE, 1, 1));
        end_group();
      end

      // Late store on that number, a later store, loads flagged by both, and last the stale
      // load, issued first, so that its squash removes none of the flagged loads. The
      // flagged loads take one load port per cycle, so the stale load finds the other free,
      // and they go on issuing until the wrap store has committed.
      stale = new_line() + 64'(8 * r);
      begin_group();
      wrap_store.push_back(timed_store(stale, `NB_SZ_DOUBLE, BASE + WRAP_AT));
      count_sq(wrap_store[$]);
      count_sq(timed_store(new_line(), `NB_SZ_DOUBLE, BASE + LATE_SECOND));
      loads.delete();
      for (int l = 0; l < FLAGGED; l++) begin
        if (l % 8 == 0) other = new_line();
        loads.push_back(timed_load(other + 64'(8 * (l % 8)), `NB_SZ_DOUBLE, BASE + 1 + l));
      end
      stale_of.push_back(timed_load(stale, `NB_SZ_DOUBLE, BASE));
      flagged_of.push_back(loads);
      end_group();
    end
  endfunction

  virtual function void expectations();
    int in_queue;
    if (SEQ_W > 10) begin
      nb_tb_fail($sformatf("achk_wrap: the sequence width is %0d, too wide to wrap in a test; build with NB_TB_SEQ_W",
                           SEQ_W));
      return;
    end
    foreach (wrap_store[r]) begin
      int phase;
      phase    = r / ROUNDS;
      in_queue = 0;
      if (!committed_at.exists(wrap_store[r])) continue;
      foreach (flagged_of[r][l])
        if (issued_at.exists(flagged_of[r][l]) &&
            issued_at[flagged_of[r][l]] + 4 <= committed_at[wrap_store[r]])
          in_queue++;
      $display("achk_wrap: round %0d, store op %0d issued in cycle %0d and committed in cycle %0d with %0d flagged loads executed, stale load op %0d issued in cycle %0d%s",
               r, wrap_store[r], issued_at[wrap_store[r]], committed_at[wrap_store[r]], in_queue,
               stale_of[r], issued_at.exists(stale_of[r]) ? issued_at[stale_of[r]] : -1,
               nb_tb_pick(squash_at.exists(stale_of[r]), ", squashed", ""));
      if (phase == 1 && in_queue == 0)
        nb_tb_fail($sformatf("achk_wrap: round %0d has no flagged load executed before the wrap", r));
    end
    // The stale load issued ahead of older loads and is marked wrapped, so its stamps read
    // as changed too and its squash may count under both causes
    for (int p = 0; p < PHASES; p++)
      if (phase_count[p][`NB_CNT_SQUASH_UNRES] + phase_count[p][`NB_CNT_SQUASH_BOTH] != ROUNDS)
        nb_tb_fail($sformatf("achk_wrap, check %s: %0d squashes counted with the unresolved cause, expected %0d",
                             nb_tb_pick(p == 1, "on", "off"),
                             phase_count[p][`NB_CNT_SQUASH_UNRES] + phase_count[p][`NB_CNT_SQUASH_BOTH],
                             ROUNDS));
    expect_exact(0, `NB_CNT_REPLAY_UNRES, ROUNDS * (FLAGGED + 1));

    // Flagged loads that executed before the wrap store committed are marked wrapped
    in_queue = 0;
    for (int r = ROUNDS; r < 2 * ROUNDS && r < wrap_store.size(); r++)
      foreach (flagged_of[r][l])
        if (committed_at.exists(wrap_store[r]) && issued_at.exists(flagged_of[r][l]) &&
            issued_at[flagged_of[r][l]] + 4 <= committed_at[wrap_store[r]])
          in_queue++;
    expect_count(1, `NB_CNT_REPLAY_UNRES, ROUNDS + in_queue, ROUNDS * (FLAGGED + 1));
  endfunction

endclass

// ----------------------------------------------------------------------------
// Stale groups, used with the check bit toggling and with random flushes
// ----------------------------------------------------------------------------
class nb_tb_achk_stale extends nb_tb_achk_base;

  localparam int GROUPS = 6;

  int overlap_load[$];
  int overlap_issues[PHASES];
  bit is_overlap[int];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  // Two loads read other granules of the late store's line and the youngest overlaps it,
  // so that its squash removes neither of the others
  virtual function void build_case(int phase);
    bit [63:0] line;
    int        granule;
    for (int g = 0; g < GROUPS; g++) begin
      line    = new_line();
      granule = (g + phase) % 8;
      begin_group();
      void'(timed_store(line + 64'(8 * granule), `NB_SZ_DOUBLE, BASE + LATE));
      void'(timed_load(line + 64'(8 * (granule ^ 1)), `NB_SZ_DOUBLE, BASE));
      void'(timed_load(line + 64'(8 * (granule ^ 4)), `NB_SZ_DOUBLE, BASE));
      overlap_load.push_back(timed_load(line + 64'(8 * granule), `NB_SZ_DOUBLE, BASE + 1));
      is_overlap[overlap_load[$]] = 1'b1;
      end_group();
    end
  endfunction

  function void note_load(bit valid, bit ready, bit [7:0] tag);
    nb_tb_inst inst;
    if (!(valid && ready)) return;
    inst = rob.find(tag);
    if (inst != null && is_overlap.exists(inst.op.index)) overlap_issues[phase_of_group()]++;
  endfunction

  virtual function void every_cycle();
    super.every_cycle();
    if (!traffic || group < 0) return;
    note_load(vif.s_ld0_valid, vif.s_ld0_ready, vif.s_ld0_tag);
    note_load(vif.s_ld1_valid, vif.s_ld1_ready, vif.s_ld1_tag);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Check bit written every few cycles while loads are in flight
// ----------------------------------------------------------------------------
class nb_tb_achk_toggle extends nb_tb_achk_stale;

  bit toggling;
  int writes;

  // The bit changes in both phases, which differ only in the setting they start from
  function new(virtual nb_lsu_if vif);
    super.new(vif);
    toggled = 1'b1;
  endfunction

  task toggle();
    while (toggling) begin
      repeat ($urandom_range(7, 2)) @(posedge vif.clk);
      if (!toggling) break;
      cfg.achk = !cfg.achk;
      apb.write(nb_tb_apb::REG_FILTER, cfg.filter_word());
      writes++;
    end
  endtask

  virtual task phase_start(int phase);
    toggling = 1'b1;
    fork
      toggle();
    join_none
  endtask

  // The bit is left as the phase began, so the next phase starts from a known setting
  virtual task phase_end(int phase);
    toggling = 1'b0;
    repeat (12) @(posedge vif.clk);
    cfg.achk = phase[0];
    apb.write(nb_tb_apb::REG_FILTER, cfg.filter_word());
  endtask

  virtual function void expectations();
    $display("achk_toggle: %0d writes of the check bit", writes);
    // Every flagged load is decided once, under the bit in force at its decision
    for (int p = 0; p < PHASES; p++) begin
      expect_exact(p, `NB_CNT_SQUASH_UNRES, GROUPS);
      expect_count(p, `NB_CNT_REPLAY_UNRES, GROUPS, 3 * GROUPS);
      if (phase_count[p][`NB_CNT_REPLAY_UNRES] + phase_count[p][`NB_CNT_CHECK_SAVED] != 3 * GROUPS)
        nb_tb_fail($sformatf("achk_toggle, phase %0d: %0d replays and %0d saves of %0d flagged loads",
                             p, phase_count[p][`NB_CNT_REPLAY_UNRES],
                             phase_count[p][`NB_CNT_CHECK_SAVED], 3 * GROUPS));
    end
    if (phase_count[0][`NB_CNT_CHECK_SAVED] + phase_count[1][`NB_CNT_CHECK_SAVED] == 0)
      nb_tb_fail("achk_toggle: no flagged load was decided with the check on");
    if (writes < 4 * GROUPS) nb_tb_fail($sformatf("achk_toggle: only %0d writes of the check bit", writes));
  endfunction

endclass

// ----------------------------------------------------------------------------
// Flushes at random tags after the loads have recorded their bounds
// ----------------------------------------------------------------------------
class nb_tb_achk_flush extends nb_tb_achk_stale;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  // Tag gaps stand for branches, so that a flush can land ahead of any op
  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.gap_max         = 1;
    cfg.flush_per_mille = 120;
    return 1'b1;
  endfunction

  virtual function void expectations();
    $display("achk_flush: %0d branch flushes, overlapping loads issued %0d and %0d times",
             rob.branch_flushes, overlap_issues[0], overlap_issues[1]);
    if (rob.branch_flushes == 0) nb_tb_fail("achk_flush: no flush was sent");
    expect_count(0, `NB_CNT_REPLAY_UNRES, 1, FAR);
    expect_count(1, `NB_CNT_REPLAY_UNRES, 0, overlap_issues[1]);
    expect_count(1, `NB_CNT_SQUASH_UNRES, 0, overlap_issues[1]);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
class nb_tb_achk_tests;

  static function bit owns(string test);
    return test inside {"achk_dr15", "achk_dr16", "achk_dr19", "achk_granule",
                        "achk_same_granule", "achk_overlap", "achk_forward", "achk_wrap",
                        "achk_toggle", "achk_flush"};
  endfunction

  static function nb_tb_directed create(virtual nb_lsu_if vif, string test);
    case (test)
      "achk_dr15":         begin nb_tb_achk_dr15 t = new(vif); return t; end
      "achk_dr16":         begin nb_tb_achk_dr16 t = new(vif); return t; end
      "achk_dr19":         begin nb_tb_achk_dr19 t = new(vif); return t; end
      "achk_granule":      begin nb_tb_achk_granule t = new(vif); return t; end
      "achk_same_granule": begin nb_tb_achk_same_granule t = new(vif); return t; end
      "achk_overlap":      begin nb_tb_achk_overlap t = new(vif); return t; end
      "achk_forward":      begin nb_tb_achk_forward t = new(vif); return t; end
      "achk_wrap":         begin nb_tb_achk_wrap t = new(vif); return t; end
      "achk_toggle":       begin nb_tb_achk_toggle t = new(vif); return t; end
      default:             begin nb_tb_achk_flush t = new(vif); return t; end
    endcase
  endfunction

endclass
