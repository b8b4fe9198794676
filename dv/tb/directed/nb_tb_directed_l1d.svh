// ============================================================================
// nb_tb_directed_l1d.svh : locked lines, permission fills, slow device
// ============================================================================

// ----------------------------------------------------------------------------
// External invalidation of a locked line, swept across the lock
// ----------------------------------------------------------------------------
class nb_tb_locked_inv extends nb_tb_directed;

  localparam int KIND_LR_SC   = 0;
  localparam int KIND_AMO     = 1;
  localparam int KIND_TIMEOUT = 2;

  localparam int LR_SC_OFFSETS   = 40;
  localparam int AMO_OFFSETS     = 32;
  localparam int TIMEOUT_OFFSETS = 12;
  localparam int TIMEOUT_STEP    = 7;
  localparam int SC_LATE         = 200;

  localparam int PHASE_BEFORE = 0;
  localparam int PHASE_LOCKED = 1;
  localparam int PHASE_AFTER  = 2;

  int                  kind[$];
  int                  offset[$];
  int                  atomic_of[$];
  int                  sc_of[$];
  bit [`NB_LINE_W-1:0] line_of[$];

  longint              lock_request_at;
  bit                  lock_seen;
  bit                  invalidated_now;
  int                  phases[3][3];
  int                  sc_results[3][2];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  function void add_case(int case_kind, int case_offset, bit [63:0] line, bit [1:0] size);
    bit [`NB_PA_W-1:0] paddr;
    bit [63:0]         target;
    int                atomic;
    int                sc;

    target = line + 64'(8 * (case_offset % 8));
    warm_va(target);
    paddr = golden.paddr_of(target);
    begin_group();
    sc = -1;
    case (case_kind)
      KIND_AMO: begin
        atomic = add_op(`NB_OP_AMO, target, size);
        program_ops[atomic].func = 8'(case_offset % (`NB_AMO_MAXU + 1));
        void'(add_load(target, size));
      end
      default: begin
        atomic = add_op(`NB_OP_LR, target, size);
        sc     = add_op(`NB_OP_SC, target, size);
      end
    endcase
    void'(add_load(line, `NB_SZ_DOUBLE));
    end_group();

    // Word atomics sign-extend
    program_ops[atomic].is_signed = size == `NB_SZ_WORD;
    if (sc >= 0) program_ops[sc].is_signed = size == `NB_SZ_WORD;
    kind.push_back(case_kind);
    offset.push_back(case_offset);
    atomic_of.push_back(atomic);
    sc_of.push_back(sc);
    line_of.push_back(paddr[`NB_PA_W-1:6]);
  endfunction

  virtual function void build_program();
    for (int k = 0; k < LR_SC_OFFSETS; k++)
      add_case(KIND_LR_SC, k, fresh_line(k % 3, 0), (k % 2) ? `NB_SZ_WORD : `NB_SZ_DOUBLE);
    for (int k = 0; k < AMO_OFFSETS; k++)
      add_case(KIND_AMO, k, fresh_line(k % 3, 1), (k % 2) ? `NB_SZ_DOUBLE : `NB_SZ_WORD);
    for (int k = 0; k < TIMEOUT_OFFSETS; k++)
      add_case(KIND_TIMEOUT, k * TIMEOUT_STEP, fresh_line(k % 3, 2), `NB_SZ_DOUBLE);
  endfunction

  // The SC of a timeout case comes long after the lock has been given up
  virtual function void start_group(int index);
    lock_request_at = -1;
    lock_seen       = 1'b0;
    invalidated_now = 1'b0;
    release_group(index, cycle + 1);
    if (kind[index] == KIND_TIMEOUT) release_op(sc_of[index], cycle + SC_LATE);
  endfunction

  // One invalidation per case, the given number of cycles after the first locked read
  virtual function void every_cycle();
    int phase;
    if (group < 0 || group >= kind.size() || groups_done) return;
    if (l1d.holds_lock(line_of[group])) lock_seen = 1'b1;
    if (lock_request_at < 0 && vif.m_l1rp_req_valid && vif.m_l1rp_req_kind == `NB_RKIND_LOCKED &&
        vif.m_l1rp_req_addr[`NB_PA_W-1:6] == line_of[group])
      lock_request_at = cycle;
    if (lock_request_at < 0 || invalidated_now || cycle != lock_request_at + offset[group]) return;
    if (l1d.holds_lock(line_of[group])) phase = PHASE_LOCKED;
    else phase = lock_seen ? PHASE_AFTER : PHASE_BEFORE;
    phases[kind[group]][phase]++;
    invalidated_now = 1'b1;
    l1d.external_invalidate(line_of[group]);
  endfunction

  // A lock keeps the reservation, and a timed-out lock has cleared it
  virtual function void committed(nb_tb_inst inst);
    int expected;
    if (group < 0 || group >= kind.size() || inst.op.index != sc_of[group]) return;
    expected = (kind[group] == KIND_TIMEOUT) ? 1 : 0;
    sc_results[kind[group]][inst.late_value != 0]++;
    if (inst.late_value != 64'(expected))
      nb_tb_fail($sformatf("%s case, invalidation %0d cycles after the locked read: SC returned %0d, expected %0d",
                           kind[group] == KIND_TIMEOUT ? "timeout" : "LR/SC", offset[group],
                           inst.late_value, expected));
  endfunction

  virtual task final_check();
    string names[3];
    names = '{"LR/SC", "AMO", "timeout"};
    foreach (names[k]) begin
      $display("%s: invalidations before the lock %0d, while locked %0d, after the unlock %0d",
               names[k], phases[k][PHASE_BEFORE], phases[k][PHASE_LOCKED], phases[k][PHASE_AFTER]);
      if (phases[k][PHASE_LOCKED] == 0) nb_tb_fail($sformatf("%s: no invalidation while locked", names[k]));
      if (k != KIND_TIMEOUT && phases[k][PHASE_BEFORE] == 0)
        nb_tb_fail($sformatf("%s: no invalidation before the lock", names[k]));
      if (phases[k][PHASE_AFTER] == 0)
        nb_tb_fail($sformatf("%s: no invalidation after the unlock", names[k]));
    end
    $display("SC results: LR/SC %0d succeeded %0d failed, timeout %0d succeeded %0d failed",
             sc_results[KIND_LR_SC][0], sc_results[KIND_LR_SC][1], sc_results[KIND_TIMEOUT][0],
             sc_results[KIND_TIMEOUT][1]);
    $display("deferred invalidations %0d, longest %0d cycles", l1d.deferrals, l1d.longest_deferral);
    if (sc_results[KIND_LR_SC][0] + sc_results[KIND_LR_SC][1] != LR_SC_OFFSETS ||
        sc_results[KIND_TIMEOUT][0] + sc_results[KIND_TIMEOUT][1] != TIMEOUT_OFFSETS)
      nb_tb_fail("testbench: an SC of the sweep did not commit");
    if (l1d.deferrals == 0) nb_tb_fail("no invalidation was deferred");
  endtask

endclass

// ----------------------------------------------------------------------------
// Write permission gained through an MSHR is a fill under no-recent-miss
// ----------------------------------------------------------------------------
class nb_tb_permission_fill extends nb_tb_directed;

  localparam int KIND_STORE_GAIN     = 0;
  localparam int KIND_STORE_WRITABLE = 1;
  localparam int KIND_STORE_ABSENT   = 2;
  localparam int KIND_AMO_GAIN       = 3;
  localparam int KIND_AMO_WRITABLE   = 4;
  localparam int KINDS               = 5;

  localparam int ROUNDS     = 6;
  localparam int DATA_LATE  = 40;

  int                  kind[$];
  int                  writer_of[$];
  int                  blocker_of[$];
  int                  older_of[$];
  int                  younger_of[$];
  bit [`NB_PA_W-1:0]   younger_paddr[$];
  bit [`NB_LINE_W-1:0] writer_line[$];

  int                  replays_now;
  int                  fills_at_start;
  int                  gains_at_start;
  int                  replayed[KINDS];
  int                  quiet[KINDS];
  int                  gains[KINDS];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.filter = `NB_FILTER_NUS_NRM;
    return 1'b1;
  endfunction

  function void place(bit [63:0] vaddr, bit resident, bit writable);
    bit [`NB_PA_W-1:0] paddr;
    paddr = golden.paddr_of(vaddr);
    l1d.resident.delete(paddr[`NB_PA_W-1:6]);
    l1d.writable.delete(paddr[`NB_PA_W-1:6]);
    if (resident) l1d.resident[paddr[`NB_PA_W-1:6]] = 1'b1;
    if (writable) l1d.writable[paddr[`NB_PA_W-1:6]] = 1'b1;
  endfunction

  // The younger load runs ahead of a blocked older load and is checked after the writer's line
  // has gained write permission, or not
  virtual function void build_program();
    bit [63:0]         written;
    bit [63:0]         blocked;
    bit [63:0]         ahead;
    bit [`NB_PA_W-1:0] paddr;
    int                k;

    for (int r = 0; r < ROUNDS; r++)
      for (k = 0; k < KINDS; k++) begin
        written = fresh_line(0, (r + k) % 3) + 64'(8 * (k % 8));
        blocked = fresh_line(1, (r + k) % 3);
        ahead   = fresh_line(2, (r + k) % 3) + 64'(8 * ((r + k) % 8));
        place(written, k != KIND_STORE_ABSENT,
              k == KIND_STORE_WRITABLE || k == KIND_AMO_WRITABLE);
        place(blocked, 1'b1, 1'b1);
        place(ahead, 1'b1, 1'b1);
        begin_group();
        if (k == KIND_AMO_GAIN || k == KIND_AMO_WRITABLE) begin
          writer_of.push_back(add_op(`NB_OP_AMO, written, `NB_SZ_DOUBLE));
          blocker_of.push_back(-1);
          older_of.push_back(-1);
        end else begin
          writer_of.push_back(add_store(written));
          blocker_of.push_back(add_store(blocked, `NB_SZ_WORD));
          older_of.push_back(add_load(blocked));
        end
        younger_of.push_back(add_load(ahead));
        end_group();
        kind.push_back(k);
        paddr = golden.paddr_of(ahead);
        younger_paddr.push_back(paddr);
        paddr = golden.paddr_of(written);
        writer_line.push_back(paddr[`NB_PA_W-1:6]);
      end
  endfunction

  // No prediction may hold the younger load back
  virtual task setup();
    apb.write(nb_tb_apb::REG_PRED_CTRL, 32'h0);
  endtask

  virtual function void start_group(int index);
    replays_now    = 0;
    fills_at_start = l1d.fills;
    gains_at_start = l1d.permission_fills;
    if (blocker_of[index] < 0) begin
      release_op(writer_of[index], cycle + 1);
      release_op(younger_of[index], cycle + 2);
      return;
    end
    release_op(writer_of[index], cycle + 1);
    release_addr(blocker_of[index], cycle + 1);
    release_data(blocker_of[index], cycle + DATA_LATE);
    release_op(older_of[index], cycle + 3);
    release_op(younger_of[index], cycle + 4);
  endfunction

  virtual function void every_cycle();
    if (group < 0 || group >= kind.size() || groups_done) return;
    if (vif.m_l1rp_req_valid && vif.m_l1rp_req_kind == `NB_RKIND_REPLAY &&
        vif.m_l1rp_req_addr[`NB_PA_W-1:3] == younger_paddr[group][`NB_PA_W-1:3])
      replays_now++;
  endfunction

  // The younger load replays exactly when a fill came between its execution and its check
  virtual function void committed(nb_tb_inst inst);
    int  k;
    bit  expected;
    if (group < 0 || group >= kind.size() || inst.op.index != younger_of[group]) return;
    k = kind[group];
    if (l1d.permission_fills > gains_at_start) gains[k]++;
    expected = k != KIND_STORE_WRITABLE && k != KIND_AMO_WRITABLE;
    if (replays_now > 0) replayed[k]++;
    else quiet[k]++;
    if ((replays_now > 0) != expected)
      nb_tb_fail($sformatf("group %0d kind %0d: younger load replayed %0d times, %s expected (%0d fills in the group)",
                           group, k, replays_now, expected ? "one replay" : "none",
                           l1d.fills - fills_at_start));
  endfunction

  virtual task final_check();
    string names[KINDS];
    names = '{"store, permission gained", "store, line writable", "store, line absent",
              "AMO, permission gained", "AMO, line writable"};
    foreach (names[k]) begin
      $display("%s: younger load replayed in %0d groups, not in %0d, permission fills in %0d",
               names[k], replayed[k], quiet[k], gains[k]);
      if (replayed[k] + quiet[k] != ROUNDS)
        nb_tb_fail($sformatf("testbench: %s ran %0d of %0d groups", names[k], replayed[k] + quiet[k],
                             ROUNDS));
    end
    if (gains[KIND_STORE_GAIN] != ROUNDS || gains[KIND_AMO_GAIN] != ROUNDS)
      nb_tb_fail("testbench: a permission-gain group saw no permission fill");
    if (gains[KIND_STORE_WRITABLE] != 0 || gains[KIND_AMO_WRITABLE] != 0)
      nb_tb_fail("testbench: a writable-line group saw a permission fill");
  endtask

endclass

// ----------------------------------------------------------------------------
// Slow uncached device, every device read returns a new value
// ----------------------------------------------------------------------------
class nb_tb_sr4 extends nb_tb_directed;

  localparam int MIN_IO_LOADS = 40;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    use_generator = 1'b1;
  endfunction

  virtual function bit choose_knobs();
    return cfg.randomize() with {
      num_ops inside {[1200 : 1600]};
      io_pct inside {[12 : 20]};
      l1_uncached_miss_pct == 100;
      l1_mshrs inside {[2 : 4]};
      l1_retry_pct inside {[0 : 3]};
      flush_per_mille inside {[0 : 10]};
      atomic_pct inside {[0 : 2]};
    };
  endfunction

  virtual task final_check();
    $display("device: %0d reads, %0d collected by committed IO loads, %0d answered by a fill",
             l1d.device.reads, l1d.device.collected, l1d.device_fills);
    if (l1d.device.collected < MIN_IO_LOADS)
      nb_tb_fail($sformatf("only %0d IO loads committed", l1d.device.collected));
    if (l1d.device.reads != l1d.device.collected)
      nb_tb_fail($sformatf("%0d device reads for %0d IO loads", l1d.device.reads,
                           l1d.device.collected));
    if (l1d.device_fills < MIN_IO_LOADS / 2)
      nb_tb_fail($sformatf("only %0d slow device reads", l1d.device_fills));
  endtask

endclass
