// ============================================================================
// nb_tb_rob.svh : core and ROB model with in-order commit check
// ============================================================================

// ----------------------------------------------------------------------------
// One allocated instance of a program op
// ----------------------------------------------------------------------------
class nb_tb_inst;
  nb_tb_op   op;
  bit [7:0]  tag;
  int        lq_idx;
  int        sq_idx;
  longint    alloc_cycle;
  longint    addr_at;
  longint    data_at;
  bit        addr_issued;
  bit        data_issued;
  int        pipe;
  bit        has_value;
  bit [63:0] value;
  bit        has_late;
  bit [63:0] late_value;
  bit        cancelled;
  bit        fault_seen;
  bit        squashed;
  bit        wrong_path;
  bit        at_head;
  longint    head_at;
  bit        counted;
endclass

class nb_tb_rob;

  virtual nb_lsu_if vif;
  nb_tb_cfg         cfg;
  nb_tb_ref         golden;
  nb_tb_gen         gen;
  nb_tb_op          ops[$];

  // Scoreboard of a multi-hart run, which takes every committed op
  nb_tb_board       board;
  int               hart;

  nb_tb_inst        window[$];
  int               next_op;
  bit [7:0]         next_tag;
  bit [7:0]         head_tag;
  int               lq_tail;
  int               sq_tail;

  // Flushes to come
  nb_tb_inst        squash_inst;
  longint           squash_flush_at;
  bit               wrong_path;
  int               wrong_path_left;
  longint           wrong_path_flush_at;
  nb_tb_inst        split_inst;
  longint           split_flush_at;
  bit               flush_sent;
  longint           flush_cycle;
  bit               forced_flush;
  bit [7:0]         forced_flush_tag;
  longint           removed_at[bit [7:0]];

  // Ports
  nb_tb_inst        alloc_slot[4];
  nb_tb_inst        port_hold[4];
  longint           wake_due[2][$];
  bit [7:0]         wake_tag[2][$];

  longint           cycle;
  longint           last_commit;
  int               committed_now;

  // Directed tests: commit stops at one op, and held ops are fetched once another commits
  int               commit_stop;
  int               fetch_after;
  nb_tb_op          held_ops[$];

  // Eight-wide frontend, for programs that give the instruction number of every op
  localparam int    FRONTEND_WIDTH = 8;
  localparam int    WINDOW_SPAN    = 200;
  bit               frontend_on;
  longint           inst_number[int];
  longint           frontend_at;
  int               frontend_next;

  // Oldest due op first on every port, never an idle port with an op due
  bit               oldest_first;

  // Load issues ahead of an older store address, by whether that store was due
  int               loads_issued;
  int               ahead_operand;
  int               ahead_port;

  // Counts
  int               allocations;
  int               committed_loads;
  int               committed_stores;
  int               committed_fences;
  int               committed_atomics;
  int               successful_sc;
  int               checked_loads;
  int               traps;
  int               load_traps;
  int               split_traps;
  int               squashes;
  int               late_values;
  int               cancels;
  int               branch_flushes;
  int               wrong_path_flushes;
  int               squash_flushes;

  function new(virtual nb_lsu_if vif, nb_tb_cfg cfg, nb_tb_ref golden);
    this.vif    = vif;
    this.cfg    = cfg;
    this.golden = golden;
    next_op     = 0;
    next_tag    = $urandom();
    last_commit = 0;
    flush_cycle = -10;
    commit_stop = -1;
    fetch_after = -1;
    reset();
  endfunction

  // Every uncommitted op is lost and fetched again after reset
  function void reset();
    foreach (window[i])
      if (!window[i].wrong_path) begin
        next_op  = window[i].op.index;
        next_tag = window[i].tag;
        break;
      end
    window.delete();
    lq_tail     = 0;
    sq_tail     = 0;
    squash_inst = null;
    split_inst  = null;
    wrong_path  = 1'b0;
    for (int p = 0; p < 4; p++) port_hold[p] = null;
    for (int s = 0; s < 4; s++) alloc_slot[s] = null;
    for (int p = 0; p < 2; p++) begin
      wake_due[p].delete();
      wake_tag[p].delete();
    end
  endfunction

  function void drive_idle();
    vif.s_alloc_valid  = '0;
    vif.s_alloc_tag    = '0;
    vif.s_alloc_op     = '0;
    vif.s_alloc_func   = '0;
    vif.s_alloc_size   = '0;
    vif.s_alloc_signed = '0;
    vif.s_alloc_aq     = '0;
    vif.s_alloc_rl     = '0;
    vif.s_alloc_pc     = '0;
    vif.s_ld0_valid    = 1'b0;
    vif.s_ld0_tag      = '0;
    vif.s_ld0_lq_idx   = '0;
    vif.s_ld0_base     = '0;
    vif.s_ld0_offset   = '0;
    vif.s_ld1_valid    = 1'b0;
    vif.s_ld1_tag      = '0;
    vif.s_ld1_lq_idx   = '0;
    vif.s_ld1_base     = '0;
    vif.s_ld1_offset   = '0;
    vif.s_sta_valid    = 1'b0;
    vif.s_sta_tag      = '0;
    vif.s_sta_sq_idx   = '0;
    vif.s_sta_base     = '0;
    vif.s_sta_offset   = '0;
    vif.s_std_valid    = 1'b0;
    vif.s_std_sq_idx   = '0;
    vif.s_std_data     = '0;
    vif.s_commit_valid = '0;
    vif.s_commit_tag   = '0;
    vif.s_flush_valid  = 1'b0;
    vif.s_flush_tag    = '0;
    vif.s_head_tag     = head_tag;
  endfunction

  // Requests offered while in reset must all be ignored
  function void drive_noise();
    vif.s_alloc_valid  = $urandom();
    vif.s_alloc_tag    = $urandom();
    vif.s_alloc_op     = $urandom() & 12'h249;
    vif.s_ld0_valid    = 1'b1;
    vif.s_ld0_lq_idx   = $urandom();
    vif.s_ld1_valid    = 1'b1;
    vif.s_ld1_lq_idx   = $urandom();
    vif.s_sta_valid    = 1'b1;
    vif.s_sta_sq_idx   = $urandom();
    vif.s_std_valid    = 1'b1;
    vif.s_std_sq_idx   = $urandom();
    vif.s_commit_valid = $urandom();
    vif.s_flush_valid  = $urandom();
  endfunction

  function void note(string text);
    if (cfg.trace) $display("%0d: %s", cycle, text);
  endfunction

  // ------------------------------------------------------------------------
  // Lookup
  // ------------------------------------------------------------------------
  static function int age(bit [7:0] tag, bit [7:0] head);
    return int'(8'(tag - head));
  endfunction

  function int position(bit [7:0] tag);
    foreach (window[i]) if (window[i].tag == tag) return i;
    return -1;
  endfunction

  function string whereabouts(bit [7:0] tag);
    if (removed_at.exists(tag) && find(tag) == null)
      return $sformatf(", removed by the flush in cycle %0d", removed_at[tag]);
    return "";
  endfunction

  function nb_tb_inst find(bit [7:0] tag);
    int i;
    i = position(tag);
    return (i < 0) ? null : window[i];
  endfunction

  function string state_of(nb_tb_inst inst);
    return $sformatf("%s tag %h: issued %0d%0d value %0d late %0d cancelled %0d squashed %0d",
                     inst.op.describe(), inst.tag, inst.addr_issued, inst.data_issued,
                     inst.has_value, inst.has_late, inst.cancelled, inst.squashed);
  endfunction

  function bit finished();
    return next_op >= ops.size() && window.size() == 0;
  endfunction

  // ------------------------------------------------------------------------
  // Results from the LSU
  // ------------------------------------------------------------------------
  function void load_result(int p, bit wake, bit [7:0] wake_tag_now, bit wb, bit cancel,
                            bit [7:0] tag, bit [63:0] data, bit fault);
    nb_tb_inst inst;

    // Wakeup promises a writeback or cancel two cycles later
    if (wake_due[p].size() > 0 && wake_due[p][0] == cycle) begin
      void'(wake_due[p].pop_front());
      begin
        bit [7:0] woken;
        woken = wake_tag[p].pop_front();
        if (find(woken) != null && !((wb || cancel) && tag == woken))
          nb_tb_fail($sformatf("pipe %0d: load %h woken but neither written back nor cancelled",
                               p, woken));
      end
    end
    if (wake) note($sformatf("pipe %0d wake %h", p, wake_tag_now));
    if (wb || cancel)
      note($sformatf("pipe %0d %s %h data %h%s", p, nb_tb_pick(cancel, "cancel", "writeback"),
                     tag, data, nb_tb_pick(fault, " fault", "")));
    if (wake) begin
      wake_due[p].push_back(cycle + 2);
      wake_tag[p].push_back(wake_tag_now);
    end

    if (!wb && !cancel) return;
    if (wb && cancel) nb_tb_fail($sformatf("pipe %0d: writeback and cancel together", p));
    inst = find(tag);

    // A load flushed after its wakeup is still cancelled, at most two cycles after the flush,
    // and its tag may already name an op allocated since
    if (cancel && removed_at.exists(tag) && cycle - removed_at[tag] <= 2 &&
        (inst == null || !inst.addr_issued))
      return;
    if (inst == null) begin
      nb_tb_fail($sformatf("pipe %0d: %s for tag %h, which is not in the window%s", p,
                           nb_tb_pick(cancel, "cancel", "writeback"), tag, whereabouts(tag)));
      return;
    end
    if (!inst.op.uses_load_port() || !inst.addr_issued) begin
      nb_tb_fail($sformatf("pipe %0d: result for %s, never issued to a load port", p,
                           inst.op.describe()));
      return;
    end
    if (inst.pipe != p)
      nb_tb_fail($sformatf("pipe %0d: result for %s issued to pipe %0d", p, inst.op.describe(),
                           inst.pipe));
    if (cancel) begin
      inst.cancelled = 1'b1;
      cancels++;
      return;
    end
    if (fault) begin
      if (!inst.op.fault)
        nb_tb_fail($sformatf("tag %h: %s written back as faulting", tag, inst.op.describe()));
      inst.fault_seen = 1'b1;
      return;
    end
    if (inst.op.fault)
      nb_tb_fail($sformatf("tag %h: %s should fault, written back with data", tag,
                           inst.op.describe()));
    if (inst.op.io || inst.op.kind == `NB_OP_LR)
      nb_tb_fail($sformatf("tag %h: %s%s written back on a load pipe", tag,
                           nb_tb_pick(inst.op.io, "IO ", ""), inst.op.describe()));
    if (inst.has_value)
      nb_tb_fail($sformatf("tag %h: %s written back twice, %h then %h", tag, inst.op.describe(),
                           inst.value, data));
    inst.has_value = 1'b1;
    inst.value     = data;
  endfunction

  function void late_result();
    nb_tb_inst inst;
    if (!vif.m_late_valid) return;
    late_values++;
    note($sformatf("late %h data %h", vif.m_late_tag, vif.m_late_data));
    inst = find(vif.m_late_tag);
    if (inst == null) begin
      nb_tb_fail($sformatf("late result for tag %h, which is not in the window%s", vif.m_late_tag,
                           whereabouts(vif.m_late_tag)));
      return;
    end
    if (inst.op.is_fence() || inst.op.kind == `NB_OP_STORE || inst.op.fault)
      nb_tb_fail($sformatf("late result for %s", inst.op.describe()));
    if (inst.has_late)
      nb_tb_fail($sformatf("second late result for %s", inst.op.describe()));
    inst.has_late   = 1'b1;
    inst.late_value = vif.m_late_data;
  endfunction

  function void squash();
    nb_tb_inst inst;
    int        at;
    if (!vif.m_squash_valid) return;
    squashes++;
    note($sformatf("squash %h", vif.m_squash_tag));
    at = position(vif.m_squash_tag);
    if (at < 0) begin
      nb_tb_fail($sformatf("squash of tag %h, which is not in the window%s", vif.m_squash_tag,
                           whereabouts(vif.m_squash_tag)));
      return;
    end
    inst = window[at];
    if (!inst.op.is_load() || inst.op.io || inst.op.fault)
      nb_tb_fail($sformatf("squash of %s, which is never replayed", inst.op.describe()));
    if (!inst.has_late)
      nb_tb_fail($sformatf("squash of %s before its late result", inst.op.describe()));
    if (inst.squashed) nb_tb_fail($sformatf("second squash of %s", inst.op.describe()));
    if (inst.counted)
      nb_tb_fail($sformatf("cycle %0d: squash of %s, which a commit-ready count covered before",
                           cycle, inst.op.describe()));
    if (squash_inst != null && position(squash_inst.tag) < at)
      nb_tb_fail($sformatf("squash of %s, younger than squashed %s", inst.op.describe(),
                           squash_inst.op.describe()));
    inst.squashed = 1'b1;
    if (squash_inst == null || position(squash_inst.tag) > at) begin
      squash_inst     = inst;
      squash_flush_at = cycle + 1 + (($urandom_range(3) == 0) ? $urandom_range(4) : 0);
    end
  endfunction

  // ------------------------------------------------------------------------
  // Commit in order within the commit-ready counts
  // ------------------------------------------------------------------------
  // What the ROB itself waits for before it commits an op
  function bit complete(nb_tb_inst inst);
    if (inst.wrong_path) return 1'b0;
    if (inst.op.is_fence()) return 1'b1;
    if (inst.op.uses_store_port())
      return inst.addr_issued && inst.data_issued &&
             (inst.op.kind == `NB_OP_STORE || inst.op.fault || inst.has_late);
    if (inst.op.fault)
      return inst.fault_seen ||
             (inst.op.kind == `NB_OP_LR && vif.m_fault_valid && vif.m_fault_tag == inst.tag);
    if (inst.op.io || inst.op.kind == `NB_OP_LR) return inst.has_late;
    return inst.has_value || inst.has_late;
  endfunction

  // Every fault the oldest-fault register may show. Of a line-crossing access, the low half
  // is listed with the access's own address and the high half with the start of the second
  // line, and either may be shown when both fault.
  function void allowed_faults(nb_tb_op op, output bit [3:0] cause[$], output bit [63:0] vaddr[$]);
    bit                store;
    bit [63:0]         start[2];
    bit [`NB_PA_W-1:0] paddr;
    bit                io[2];
    bit [1:0]          fault[2];
    int                halves;

    store    = !(op.kind inside {`NB_OP_LOAD, `NB_OP_LR});
    start[0] = op.vaddr();
    start[1] = {start[0][63:6] + 58'd1, 6'h0};
    cause.delete();
    vaddr.delete();
    if (op.is_fence()) return;
    if (op.is_atomic() && (op.vaddr() & 64'(op.bytes() - 1)) != 0) begin
      cause.push_back(store ? `NB_CAUSE_ST_MISALIGN : `NB_CAUSE_LD_MISALIGN);
      vaddr.push_back(start[0]);
      return;
    end

    halves = op.crosses_line() ? 2 : 1;
    for (int h = 0; h < halves; h++) begin
      if (!nb_tb_pagemap::canonical(start[h])) fault[h] = `NB_TLB_PAGE;
      else golden.pagemap.translate(start[h], paddr, io[h], fault[h]);
      if (fault[h] == `NB_TLB_OK) continue;
      if (fault[h] == `NB_TLB_PAGE) cause.push_back(store ? `NB_CAUSE_ST_PAGE : `NB_CAUSE_LD_PAGE);
      else cause.push_back(store ? `NB_CAUSE_ST_ACCESS : `NB_CAUSE_LD_ACCESS);
      vaddr.push_back(start[h]);
    end
    if (cause.size() == 0 && op.is_atomic() && io[0]) begin
      cause.push_back(store ? `NB_CAUSE_ST_ACCESS : `NB_CAUSE_LD_ACCESS);
      vaddr.push_back(start[0]);
    end
  endfunction

  function void check_commit(nb_tb_inst inst);
    bit [63:0] expected;
    bit [63:0] seen;

    if (inst.op.fault) begin
      bit        agree;
      bit [3:0]  cause[$];
      bit [63:0] vaddr[$];
      allowed_faults(inst.op, cause, vaddr);
      agree = cause.size() != 0 && cause.size() == inst.op.fault_cause.size();
      foreach (cause[i])
        if (!inst.op.allows_fault(cause[i], vaddr[i])) agree = 1'b0;
      if (!agree)
        nb_tb_fail($sformatf("testbench: %s, the generator and the ROB model disagree on its fault",
                             inst.op.describe()));
      if (!vif.m_fault_valid || vif.m_fault_tag != inst.tag)
        nb_tb_fail($sformatf("tag %h: %s at commit, oldest-fault register %s tag %h", inst.tag,
                             inst.op.describe(), nb_tb_pick(vif.m_fault_valid, "holds", "empty"),
                             vif.m_fault_tag));
      else if (!inst.op.allows_fault(vif.m_fault_cause, vif.m_fault_vaddr))
        nb_tb_fail($sformatf("tag %h: %s fault cause %0d address %h, expected %s", inst.tag,
                             inst.op.describe(), vif.m_fault_cause, vif.m_fault_vaddr,
                             inst.op.fault_list()));
      traps++;
      if (inst.op.is_load()) load_traps++;
      if (inst.op.crosses_line()) split_traps++;
      return;
    end
    if (vif.m_fault_valid && vif.m_fault_tag == inst.tag)
      nb_tb_fail($sformatf("tag %h: %s commits while the fault register names it", inst.tag,
                           inst.op.describe()));

    case (inst.op.kind)
      `NB_OP_STORE: begin
        golden.store(inst.op);
        committed_stores++;
        return;
      end
      `NB_OP_FENCE, `NB_OP_FENCE_TSO: begin
        committed_fences++;
        return;
      end
      `NB_OP_SC: begin
        string problem;
        committed_atomics++;
        if (!golden.store_conditional(inst.op, inst.late_value, problem))
          nb_tb_fail($sformatf("tag %h: %s: %s", inst.tag, inst.op.describe(), problem));
        if (inst.late_value == 0) successful_sc++;
        return;
      end
      `NB_OP_LR, `NB_OP_AMO: begin
        committed_atomics++;
        if (inst.op.kind == `NB_OP_LR) expected = golden.load_reserved(inst.op);
        else expected = golden.amo(inst.op);
        if (!inst.op.shared && inst.late_value != expected)
          nb_tb_fail($sformatf("tag %h: %s returned %h, expected %h", inst.tag, inst.op.describe(),
                               inst.late_value, expected));
        return;
      end
      default: ;
    endcase

    committed_loads++;
    if (inst.has_late && !inst.squashed && !inst.op.io)
      nb_tb_fail($sformatf("tag %h: %s commits a late value without a squash", inst.tag,
                           inst.op.describe()));
    seen     = inst.has_late ? inst.late_value : inst.value;
    if (inst.op.shared) return;
    expected = golden.load(inst.op);
    checked_loads++;
    if (seen != expected)
      nb_tb_fail($sformatf("tag %h: %s committed %h, expected %h%s", inst.tag, inst.op.describe(),
                           seen, expected, nb_tb_pick(inst.squashed, " (replayed)", "")));
  endfunction

  // Whether the LSU may count an entry of an op as commit-ready, from what its ports showed in
  // earlier cycles. Results arrive at the end of a cycle and the counts are registered, so a
  // count never covers an entry on the strength of a result of its own cycle. The SQ entry of
  // an SC, AMO or FENCE.TSO is judged as a store, because the LQ count holds the op back
  // until it completes.
  function bit may_be_ready(nb_tb_inst inst, bit store_entry, output string missing);
    missing = "";
    if (store_entry) begin
      if (inst.op.uses_store_port() && !inst.addr_issued) missing = "before its address issued";
      else if (inst.op.uses_store_port() && !inst.op.fault && !inst.data_issued)
        missing = "before its data issued";
    end else if (inst.op.is_fence()) begin
      if (!inst.at_head || inst.head_at >= cycle) missing = "before it reached the head";
    end else if (vif.m_squash_valid && vif.m_squash_tag == inst.tag) begin
      missing = "in the cycle of its squash";
    end else if (inst.op.fault) begin
      if (!inst.addr_issued) missing = "before its issue";
    end else if (inst.op.uses_store_port() || inst.op.io || inst.op.kind == `NB_OP_LR) begin
      if (!inst.has_late) missing = "before its late result";
    end else if (!inst.has_value) begin
      missing = "before its writeback";
    end
    return missing == "";
  endfunction

  // The counts cover consecutive entries from each head, so they may name only ops of the
  // window that can be commit-ready
  function void check_ready_counts();
    int    count[2];
    int    left[2];
    string queue[2];
    string missing;
    bit    takes[2];

    count[0] = vif.m_cready_lq;
    count[1] = vif.m_cready_sq;
    queue[0] = "LQ";
    queue[1] = "SQ";
    left     = count;
    foreach (window[i]) begin
      takes[0] = window[i].op.takes_lq();
      takes[1] = window[i].op.takes_sq();
      for (int q = 0; q < 2; q++) begin
        if (!takes[q] || left[q] == 0) continue;
        left[q]--;
        window[i].counted = 1'b1;
        if (!may_be_ready(window[i], q == 1, missing))
          nb_tb_fail($sformatf("cycle %0d: commit-ready %s count %0d covers %s %s", cycle,
                               queue[q], count[q], state_of(window[i]), missing));
      end
    end
    for (int q = 0; q < 2; q++)
      if (left[q] > 0)
        nb_tb_fail($sformatf("cycle %0d: commit-ready %s count %0d with %0d %s entries in the window",
                             cycle, queue[q], count[q], count[q] - left[q], queue[q]));
  endfunction

  function void commit(output bit trap_now, output bit [7:0] trap_tag);
    int        lq_budget;
    int        sq_budget;
    int        lq_used;
    int        sq_used;
    int        count;
    int        limit;
    nb_tb_inst inst;

    trap_now  = 1'b0;
    trap_tag  = '0;
    lq_budget = vif.m_cready_lq;
    sq_budget = vif.m_cready_sq;
    lq_used   = 0;
    sq_used   = 0;
    count     = 0;
    limit     = ($urandom_range(99) < cfg.commit_idle_pct) ? $urandom_range(3) : 4;
    if (lq_budget > 4 || sq_budget > 4)
      nb_tb_fail($sformatf("commit-ready counts %0d and %0d above four", lq_budget, sq_budget));
    check_ready_counts();

    while (count < limit && count < window.size()) begin
      inst = window[count];
      if (inst.op.takes_lq() && lq_used >= lq_budget) break;
      if (inst.op.takes_sq() && sq_used >= sq_budget) break;
      if (!complete(inst) || (commit_stop >= 0 && inst.op.index == commit_stop)) break;

      // A squash seen this cycle stops commit at the squashed load
      if (vif.m_squash_valid && vif.m_squash_tag == inst.tag) break;
      // The squashed load itself commits no earlier than the cycle of its flush, so the flush
      // tag never becomes the head tag
      if (squash_inst != null && (position(squash_inst.tag) < count ||
          (position(squash_inst.tag) == count && cycle < squash_flush_at))) break;
      if (inst.op.takes_lq()) lq_used++;
      if (inst.op.takes_sq()) sq_used++;
      vif.s_commit_valid[count]    = 1'b1;
      vif.s_commit_tag[8*count+:8] = inst.tag;
      note($sformatf("commit %h %s", inst.tag, inst.op.describe()));
      check_commit(inst);
      if (board != null && !inst.op.fault) board.commit(hart, inst);
      count++;
      if (fetch_after >= 0 && inst.op.index == fetch_after) begin
        while (held_ops.size() > 0) ops.push_back(held_ops.pop_front());
        fetch_after = -1;
      end
      if (inst.op.fault) begin
        trap_now = 1'b1;
        trap_tag = inst.tag;
        break;
      end
    end

    if (count > 0) last_commit = cycle;
    committed_now = count;
    repeat (count) begin
      if (window[0] == squash_inst && window.size() == 1) squash_inst = null;
      void'(window.pop_front());
    end
  endfunction

  // ------------------------------------------------------------------------
  // Flush
  // ------------------------------------------------------------------------
  function void flush(bit [7:0] tag);
    int first;
    first = -1;
    foreach (window[i])
      if (first < 0 && age(window[i].tag, head_tag) >= age(tag, head_tag)) first = i;
    if (first < 0) begin
      nb_tb_fail($sformatf("testbench: flush at %h removes nothing", tag));
      return;
    end
    vif.s_flush_valid = 1'b1;
    vif.s_flush_tag   = tag;
    note($sformatf("flush %h, head %h", tag, head_tag));
    flush_cycle       = cycle;
    flush_sent        = 1'b1;

    next_tag = tag;
    for (int i = window.size() - 1; i >= first; i--)
      if (!window[i].wrong_path) next_op = window[i].op.index;
    wrong_path = 1'b0;
    foreach (window[i]) if (i < first && window[i].wrong_path) wrong_path = 1'b1;
    for (int i = window.size() - 1; i >= first; i--) begin
      if (window[i].op.takes_lq()) lq_tail = window[i].lq_idx;
      if (window[i].op.takes_sq()) sq_tail = window[i].sq_idx;
    end
    for (int p = 0; p < 4; p++)
      if (port_hold[p] != null && age(port_hold[p].tag, head_tag) >= age(tag, head_tag))
        port_hold[p] = null;
    if (squash_inst != null && age(squash_inst.tag, head_tag) + 1 >= age(tag, head_tag))
      squash_inst = null;
    while (window.size() > first) removed_at[window.pop_back().tag] = cycle;
  endfunction

  function void pick_flush(bit trap_now, bit [7:0] trap_tag);
    int at;
    int low;
    int high;

    flush_sent = 1'b0;
    if (trap_now) begin
      if (window.size() > 0) flush(trap_tag + 1);
      return;
    end

    // A flush asked for by a directed test, never at the head
    if (forced_flush) begin
      forced_flush = 1'b0;
      if (squash_inst == null && position(forced_flush_tag) > 0) begin
        branch_flushes++;
        flush(forced_flush_tag);
        return;
      end
    end

    // A squashed load on a wrong path goes with the wrong-path flush
    if (squash_inst != null && !squash_inst.wrong_path && cycle >= squash_flush_at) begin
      at = position(squash_inst.tag);
      if (at + 1 < window.size()) begin
        flush(squash_inst.tag + 1);
        squash_flushes++;
      end
      squash_inst = null;
      return;
    end

    // Wrong-path ops go before the op ahead of them has left, so their tag never becomes the
    // head tag
    if (wrong_path) begin
      at = -1;
      foreach (window[i]) if (at < 0 && window[i].wrong_path) at = i;
      if (at == 0 && committed_now == 0) nb_tb_fail("testbench: a wrong-path op reached the head");
      if (at > 0 && cycle >= wrong_path_flush_at || at == 0 && committed_now > 0) begin
        wrong_path_flushes++;
        flush(window[at].tag);
        return;
      end
    end

    if (squash_inst != null || window.size() < 2) return;

    // Between the two halves of a line-crossing access, at its own tag or just after it
    if (split_inst != null && cycle >= split_flush_at) begin
      at = position(split_inst.tag);
      if (at >= 0 && window[at] != split_inst) at = -1;
      split_inst = null;
      if (at >= 1 && $urandom_range(1)) begin
        branch_flushes++;
        flush(window[at].tag);
        return;
      end
      if (at >= 0 && at + 1 < window.size()) begin
        branch_flushes++;
        flush(window[at].tag + 1);
        return;
      end
    end

    if ($urandom_range(999) >= cfg.flush_per_mille) return;

    // A random tag after the oldest uncommitted op, possibly between two ops
    at   = $urandom_range(window.size() - 1, 1);
    low  = age(window[at-1].tag, head_tag) + 1;
    high = age(window[at].tag, head_tag);
    branch_flushes++;
    flush(head_tag + 8'($urandom_range(high, low)));
  endfunction

  // ------------------------------------------------------------------------
  // Allocation, up to four per cycle within the free counts
  // ------------------------------------------------------------------------
  function void allocate();
    int        lq_free;
    int        sq_free;
    int        lq_used;
    int        sq_used;
    int        lq_window;
    int        sq_window;
    int        limit;
    longint    fetch_limit;
    int        slot;
    bit [7:0]  tag;
    nb_tb_op   op;
    nb_tb_inst inst;

    lq_free   = vif.s_alloc_lq_free;
    sq_free   = vif.s_alloc_sq_free;
    lq_window = 0;
    sq_window = 0;
    foreach (window[i]) begin
      if (window[i].op.takes_lq()) lq_window++;
      if (window[i].op.takes_sq()) sq_window++;
    end
    if (lq_free > 4 || sq_free > 4 || lq_free > `NB_TB_LQ_DEPTH - lq_window ||
        sq_free > `NB_TB_SQ_DEPTH - sq_window)
      nb_tb_fail($sformatf("free counts LQ %0d SQ %0d with %0d and %0d entries in use", lq_free,
                           sq_free, lq_window, sq_window));
    if (cycle == flush_cycle + 1 && (lq_free != 0 || sq_free != 0))
      nb_tb_fail($sformatf("free counts LQ %0d SQ %0d in the cycle after a flush", lq_free,
                           sq_free));

    for (int s = 0; s < 4; s++) alloc_slot[s] = null;

    // A cycle limit ends the program at the next op to fetch
    if (cfg.cycle_limit > 0 && cycle >= cfg.cycle_limit && ops.size() > next_op) begin
      note($sformatf("cycle limit, program ends after op %0d", next_op));
      while (ops.size() > next_op) void'(ops.pop_back());
    end
    // A flush or reset sends the frontend back to just after the last op kept
    if (frontend_on && next_op != frontend_next) begin
      frontend_at   = (next_op > 0) ? inst_number[next_op - 1] + 1 : 0;
      frontend_next = next_op;
    end

    if (flush_sent || squash_inst != null) return;
    if (!cfg.alloc_every_cycle && $urandom_range(99) < cfg.alloc_idle_pct) return;

    limit       = cfg.alloc_every_cycle ? 4 : $urandom_range(4, 1);
    fetch_limit = frontend_at + FRONTEND_WIDTH;
    if (frontend_on) limit = 4;
    lq_used = 0;
    sq_used = 0;
    slot    = 0;

    // Now and then a mispredicted branch, followed by ops that are never committed
    if (!wrong_path && window.size() > 0 && next_op < ops.size() &&
        $urandom_range(99) < cfg.wrong_path_pct) begin
      wrong_path          = 1'b1;
      wrong_path_left     = $urandom_range(8, 1);
      wrong_path_flush_at = cycle + 2 + $urandom_range(20);
    end
    if (wrong_path && wrong_path_left == 0) return;

    // A wrong path needs an older op in the window, or its flush tag would be the head tag
    if (wrong_path && window.size() == 0) wrong_path = 1'b0;

    while (slot < limit && (wrong_path ? wrong_path_left > 0 : next_op < ops.size())) begin
      op = wrong_path ? gen.make_op(-1) : ops[next_op];
      if (op.takes_lq() && lq_used + 1 > lq_free) break;
      if (op.takes_sq() && sq_used + 1 > sq_free) break;

      // Tags of the frontend model step over the other instructions, which fill the window too
      if (frontend_on && !wrong_path) begin
        int gap;
        if (inst_number[op.index] >= fetch_limit) break;
        gap = int'(inst_number[op.index] - ((op.index > 0) ? inst_number[op.index - 1] + 1 : 0));
        if (window.size() > 0 && age(next_tag, window[0].tag) + gap > WINDOW_SPAN) break;
        tag = next_tag + 8'(gap);
      end else begin
        tag = next_tag + 8'($urandom_range(cfg.gap_max));
        if (window.size() > 0 && age(tag, window[0].tag) > WINDOW_SPAN) break;
      end

      inst             = new();
      inst.op          = op;
      inst.tag         = tag;
      inst.alloc_cycle = cycle;
      inst.addr_at     = cycle + 1 + $urandom_range(cfg.issue_delay_max);
      inst.data_at     = cycle + 1 + $urandom_range(cfg.issue_delay_max);
      inst.lq_idx      = -1;
      inst.sq_idx      = -1;
      inst.wrong_path  = wrong_path;
      if (op.takes_lq()) begin
        inst.lq_idx = lq_tail;
        lq_tail     = (lq_tail + 1) % `NB_TB_LQ_DEPTH;
        lq_used++;
      end
      if (op.takes_sq()) begin
        inst.sq_idx = sq_tail;
        sq_tail     = (sq_tail + 1) % `NB_TB_SQ_DEPTH;
        sq_used++;
      end

      vif.s_alloc_valid[slot]                          = 1'b1;
      vif.s_alloc_tag[8*slot+:8]                       = tag;
      vif.s_alloc_op[`NB_OP_W*slot+:`NB_OP_W]          = op.kind;
      vif.s_alloc_func[`NB_FUNC_W*slot+:`NB_FUNC_W]    = op.func;
      vif.s_alloc_size[`NB_SIZE_W*slot+:`NB_SIZE_W]    = op.size;
      vif.s_alloc_signed[slot]                         = op.is_signed;
      vif.s_alloc_aq[slot]                             = op.aq;
      vif.s_alloc_rl[slot]                             = op.rl;
      vif.s_alloc_pc[64*slot+:64]                      = op.pc;
      alloc_slot[slot] = inst;
      note($sformatf("allocate %h %s lq %0d sq %0d", tag, op.describe(), inst.lq_idx, inst.sq_idx));
      window.push_back(inst);
      allocations++;
      next_tag = tag + 1;
      if (wrong_path) wrong_path_left--;
      else begin
        if (frontend_on) frontend_at = inst_number[op.index] + 1;
        next_op++;
      end
      slot++;
    end

    // Other instructions ahead of the next op take the rest of the frontend width
    if (frontend_on) begin
      if (!wrong_path && next_op < ops.size() && inst_number[ops[next_op].index] > frontend_at)
        frontend_at = (inst_number[ops[next_op].index] < fetch_limit) ?
                      inst_number[ops[next_op].index] : fetch_limit;
      frontend_next = next_op;
    end
  endfunction

  // Indices come back combinationally in the allocation cycle
  function void check_indices();
    int lq_seen;
    int sq_seen;
    for (int s = 0; s < 4; s++) begin
      if (alloc_slot[s] == null) continue;
      lq_seen = vif.s_alloc_lq_idx[`NB_TB_LQ_IDX_W*s+:`NB_TB_LQ_IDX_W];
      sq_seen = vif.s_alloc_sq_idx[`NB_TB_SQ_IDX_W*s+:`NB_TB_SQ_IDX_W];
      if (alloc_slot[s].op.takes_lq() && lq_seen != alloc_slot[s].lq_idx) begin
        nb_tb_fail($sformatf("slot %0d: %s given LQ index %0d, expected %0d", s,
                             alloc_slot[s].op.describe(), lq_seen, alloc_slot[s].lq_idx));
        alloc_slot[s].lq_idx = lq_seen;
      end
      if (alloc_slot[s].op.takes_sq() && sq_seen != alloc_slot[s].sq_idx) begin
        nb_tb_fail($sformatf("slot %0d: %s given SQ index %0d, expected %0d", s,
                             alloc_slot[s].op.describe(), sq_seen, alloc_slot[s].sq_idx));
        alloc_slot[s].sq_idx = sq_seen;
      end
    end
  endfunction

  // ------------------------------------------------------------------------
  // Issue in random order
  // ------------------------------------------------------------------------
  function nb_tb_inst choose(int port);
    nb_tb_inst candidates[$];
    foreach (window[i]) begin
      nb_tb_inst inst;
      inst = window[i];
      if (inst.alloc_cycle >= cycle) continue;
      if (inst == port_hold[0] || inst == port_hold[1] || inst == port_hold[2] ||
          inst == port_hold[3]) continue;
      if (port < 2 && inst.op.uses_load_port() && !inst.addr_issued && cycle >= inst.addr_at)
        candidates.push_back(inst);
      if (port == 2 && inst.op.uses_store_port() && !inst.addr_issued && cycle >= inst.addr_at)
        candidates.push_back(inst);
      if (port == 3 && inst.op.uses_store_port() && !inst.data_issued && cycle >= inst.data_at)
        candidates.push_back(inst);
    end
    if (candidates.size() == 0) return null;
    if (oldest_first || $urandom_range(1)) return candidates[0];
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // A store address issued in the same cycle counts as resolved
  function void count_ahead(nb_tb_inst load);
    bit operand_late;
    bit port_wait;
    operand_late = 1'b0;
    port_wait    = 1'b0;
    foreach (window[i]) begin
      if (window[i] == load) break;
      if (window[i].wrong_path || !window[i].op.uses_store_port() || window[i].addr_issued)
        continue;
      if (cycle < window[i].addr_at) operand_late = 1'b1;
      else port_wait = 1'b1;
    end
    loads_issued++;
    if (operand_late) ahead_operand++;
    else if (port_wait) ahead_port++;
  endfunction

  function void issue();
    bit        ready[4];
    nb_tb_inst inst;
    nb_tb_inst loads_now[$];

    ready[0] = vif.s_ld0_ready;
    ready[1] = vif.s_ld1_ready;
    ready[2] = vif.s_sta_ready;
    ready[3] = vif.s_std_ready;
    for (int p = 0; p < 4; p++) begin
      if (port_hold[p] == null && (oldest_first || $urandom_range(99) >= cfg.issue_idle_pct))
        port_hold[p] = choose(p);
      inst = port_hold[p];
      if (inst == null) continue;
      case (p)
        0: begin
          vif.s_ld0_valid  = 1'b1;
          vif.s_ld0_tag    = inst.tag;
          vif.s_ld0_lq_idx = inst.lq_idx;
          vif.s_ld0_base   = inst.op.base;
          vif.s_ld0_offset = inst.op.offset;
        end
        1: begin
          vif.s_ld1_valid  = 1'b1;
          vif.s_ld1_tag    = inst.tag;
          vif.s_ld1_lq_idx = inst.lq_idx;
          vif.s_ld1_base   = inst.op.base;
          vif.s_ld1_offset = inst.op.offset;
        end
        2: begin
          vif.s_sta_valid  = 1'b1;
          vif.s_sta_tag    = inst.tag;
          vif.s_sta_sq_idx = inst.sq_idx;
          vif.s_sta_base   = inst.op.base;
          vif.s_sta_offset = inst.op.offset;
        end
        default: begin
          vif.s_std_valid  = 1'b1;
          vif.s_std_sq_idx = inst.sq_idx;
          vif.s_std_data   = inst.op.data;
        end
      endcase
      if (ready[p]) begin
        note($sformatf("issue port %0d %h %s", p, inst.tag, inst.op.describe()));
        if (p == 3) inst.data_issued = 1'b1;
        else begin
          if (p < 2) loads_now.push_back(inst);
          inst.addr_issued = 1'b1;
          inst.pipe        = p;
          if (inst.op.crosses_line() && split_inst == null &&
              $urandom_range(99) < cfg.split_flush_pct) begin
            split_inst     = inst;
            split_flush_at = cycle + $urandom_range(3, 1);
          end
        end
        port_hold[p] = null;
      end
    end
    foreach (loads_now[i]) count_ahead(loads_now[i]);
  endfunction

  // ------------------------------------------------------------------------
  // Requests at the start of a cycle, from registered outputs
  // ------------------------------------------------------------------------
  function void drive(longint cycle);
    bit       trap_now;
    bit [7:0] trap_tag;

    this.cycle     = cycle;
    drive_idle();
    head_tag       = (window.size() > 0) ? window[0].tag : next_tag;
    vif.s_head_tag = head_tag;
    if (window.size() > 0 && !window[0].at_head) begin
      window[0].at_head = 1'b1;
      window[0].head_at = cycle;
    end

    commit(trap_now, trap_tag);
    pick_flush(trap_now, trap_tag);
    allocate();
    issue();
  endfunction

  // ------------------------------------------------------------------------
  // Results at the end of a cycle, because writeback data follows the L1D
  // answer of the same cycle
  // ------------------------------------------------------------------------
  function void sample(longint cycle);
    this.cycle = cycle;
    load_result(0, vif.m_ld0_wake_valid, vif.m_ld0_wake_tag, vif.m_ld0_wb_valid,
                vif.m_ld0_cancel, vif.m_ld0_wb_tag, vif.m_ld0_wb_data, vif.m_ld0_wb_fault);
    load_result(1, vif.m_ld1_wake_valid, vif.m_ld1_wake_tag, vif.m_ld1_wb_valid,
                vif.m_ld1_cancel, vif.m_ld1_wb_tag, vif.m_ld1_wb_data, vif.m_ld1_wb_fault);
    late_result();
    squash();
    check_indices();
  endfunction

endclass
