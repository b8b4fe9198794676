// ============================================================================
// nb_tb_directed_relook.svh : flagged load sent back at compare for a new lookup
// ============================================================================

// ----------------------------------------------------------------------------
// Flagged load whose bucket is written while it is in flight without a read
// ----------------------------------------------------------------------------
// Each round has a store to a line of its own whose address comes late, a load
// issued after the store has left the SQ, a load that replays because another
// line of its bucket was written, the flagged load, younger loads and loads that
// a branch flush removes. The flush and a write to another line of the flagged
// load's bucket are swept around the replay read, so that in some rounds the
// flagged load trails the replayed one and the write lands while it is in
// flight without a read.
class nb_tb_achk_relook extends nb_tb_directed;

  localparam int ROUNDS    = 24;
  localparam int EARLY_AT  = 2;
  localparam int STORE_AT  = 14;
  localparam int LATE_AT   = 26;
  localparam int YOUNGER   = 3;
  localparam int FLUSHED   = 2;
  localparam int STEPS     = 6;
  localparam int FIRST     = 2;
  localparam int SHIFTS    = 4;
  // cycles from the late load's issue to the replay read
  localparam int READ_LEAD = 6;
  // The flagged load trails the replayed one by four stages, is stopped at
  // compare, waits for the lookup and is read, 11 cycles after the first read.
  localparam int SENT_BACK = 11;

  // Ops of each round
  int                store_op[$];
  int                late_op[$];
  int                replayed_op[$];
  int                flagged_op[$];
  int                younger_op[$][$];
  int                flushed_op[$][$];
  bit [63:0]         replayed_mate[$];
  bit [63:0]         flagged_mate[$];
  int                inv_step[$];
  int                flush_shift[$];

  // What the ports showed in each round
  longint            first_read_at[int];
  longint            inv_at[int];
  longint            flagged_read_at[int];
  longint            flush_at[int];
  bit                mate_armed;
  longint            inv_due;
  longint            flush_due;
  int                reached;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    inv_due   = -1;
    flush_due = -1;
  endfunction

  // No-unresolved-store with no-recent-snoop, address check on
  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.filter      = `NB_FILTER_NUS_NRS;
    cfg.achk        = 1'b1;
    cfg.achk_toggle = 0;
    return 1'b1;
  endfunction

  // The predictor would hold the flagged loads back on the late store
  virtual task setup();
    apb.write(nb_tb_apb::REG_PRED_CTRL, 32'h0);
  endtask

  // Another line of the bucket of vaddr, in the third page of a region
  function bit [63:0] bucket_mate(bit [63:0] vaddr, int r);
    return page_va(r, 2) + 64'(vaddr[11:6]) * 64'd64;
  endfunction

  function bit [63:0] warm_line(int r, int p);
    bit [63:0] vaddr;
    vaddr = fresh_line(r, p);
    warm_va(vaddr);
    return vaddr;
  endfunction

  virtual function void build_program();
    int        r;
    int        loads[$];
    bit [63:0] own;
    bit [63:0] replayed_line;
    bit [63:0] flagged_line;
    bit [63:0] younger_line;
    for (int g = 0; g < ROUNDS; g++) begin
      r             = g % 3;
      replayed_line = warm_line(r, (g / 3) % 2);
      flagged_line  = warm_line(r, (g / 3) % 2);
      younger_line  = warm_line(r, 1 - (g / 3) % 2);
      own           = warm_line(r, 1 - (g / 3) % 2);
      begin_group();
      store_op.push_back(add_store(own + 64'(8 * (g % 8))));
      late_op.push_back(add_load(warm_line((r + 1) % 3, (g / 3) % 2)));
      replayed_op.push_back(add_load(replayed_line + 64'(8 * ((g + 1) % 8))));
      flagged_op.push_back(add_load(flagged_line + 64'(8 * ((g + 2) % 8))));
      loads.delete();
      for (int i = 0; i < YOUNGER; i++) loads.push_back(add_load(younger_line + 64'(8 * i)));
      younger_op.push_back(loads);
      loads.delete();
      for (int i = 0; i < FLUSHED; i++) loads.push_back(add_load(younger_line + 64'(8 * (i + 4))));
      flushed_op.push_back(loads);
      end_group();
      replayed_mate.push_back(bucket_mate(replayed_line, (r + 2) % 3));
      flagged_mate.push_back(bucket_mate(flagged_line, (r + 1) % 3));
      inv_step.push_back(FIRST + g % STEPS);
      flush_shift.push_back((g / STEPS) % SHIFTS - SHIFTS / 2);
    end
  endfunction

  virtual function void start_group(int index);
    mate_armed = 1'b0;
    inv_due    = -1;
    flush_due  = -1;
    release_data(store_op[index], cycle + EARLY_AT);
    release_addr(store_op[index], cycle + STORE_AT);
    release_op(late_op[index], cycle + LATE_AT);
    release_op(replayed_op[index], cycle + EARLY_AT);
    release_op(flagged_op[index], cycle + EARLY_AT);
    foreach (younger_op[index][i]) release_op(younger_op[index][i], cycle + EARLY_AT + 1);
    foreach (flushed_op[index][i]) release_op(flushed_op[index][i], cycle + EARLY_AT + 1);
  endfunction

  function void remote_write(bit [63:0] vaddr);
    remote_paddr   = golden.paddr_of(vaddr);
    remote_bytes   = 8;
    remote_data    = next_data();
    remote_pending = 1'b1;
  endfunction

  // The replayed load's bucket is written once it has executed
  virtual function void group_cycle(int index, longint t);
    if (t == EARLY_AT + 6 && !mate_armed) begin
      remote_write(replayed_mate[index]);
      mate_armed = 1'b1;
    end
  endfunction

  function bit on_line(bit [`NB_PA_W-1:0] paddr, bit [63:0] vaddr);
    bit [`NB_PA_W-1:0] line;
    line = golden.paddr_of(vaddr);
    return paddr[`NB_PA_W-1:6] == line[`NB_PA_W-1:6];
  endfunction

  virtual function void every_cycle();
    nb_tb_inst         inst;
    bit [`NB_PA_W-1:0] mate;
    if (!traffic || group < 0 || group >= ROUNDS) return;

    // Replay reads of the replayed and the flagged load
    if (vif.m_l1rp_req_valid && vif.m_l1rp_req_kind == `NB_RKIND_REPLAY) begin
      if (on_line(vif.m_l1rp_req_addr, program_ops[replayed_op[group]].vaddr()) &&
          !first_read_at.exists(group)) begin
        first_read_at[group] = cycle;
        inv_due              = cycle + inv_step[group];
      end
      if (on_line(vif.m_l1rp_req_addr, program_ops[flagged_op[group]].vaddr()) &&
          inv_at.exists(group) && !flagged_read_at.exists(group))
        flagged_read_at[group] = cycle;
    end

    // Branch flush of the last loads, timed from the late load's issue
    if (flush_due < 0 && issued_at.exists(late_op[group]))
      flush_due = issued_at[late_op[group]] + READ_LEAD + flush_shift[group];
    if (cycle + 1 == flush_due) begin
      inst = live(flushed_op[group][0]);
      if (inst != null) begin
        rob.forced_flush     = 1'b1;
        rob.forced_flush_tag = inst.tag;
      end
    end

    // Write of the flagged load's bucket
    if (cycle == inv_due) begin
      remote_write(flagged_mate[group]);
      inv_due = -1;
    end
    mate = golden.paddr_of(flagged_mate[group]);
    if (vif.s_l1ev_inv_valid && vif.s_l1ev_inv_line == mate[`NB_PA_W-1:6] &&
        !inv_at.exists(group))
      inv_at[group] = cycle;

    if (vif.s_flush_valid && !flush_at.exists(group)) flush_at[group] = cycle;
  endfunction

  function longint seen(ref longint times[int], input int g);
    return times.exists(g) ? times[g] : -1;
  endfunction

  // The flagged load is read after the write and later than a load read with no stop could be
  virtual task final_check();
    for (int g = 0; g < ROUNDS; g++) begin
      $display("relook: round %0d, first read in cycle %0d, flush %0d, write %0d, flagged read %0d",
               g, seen(first_read_at, g), seen(flush_at, g), seen(inv_at, g),
               seen(flagged_read_at, g));
      if (first_read_at.exists(g) && inv_at.exists(g) && flagged_read_at.exists(g) &&
          inv_at[g] > first_read_at[g] && flagged_read_at[g] - first_read_at[g] >= SENT_BACK)
        reached++;
    end
    $display("relook: %0d of %0d rounds reached", reached, ROUNDS);
    if (reached == 0) nb_tb_fail("relook: no round reached its case");
  endtask

endclass

// ----------------------------------------------------------------------------
// Names of the tests in this file
// ----------------------------------------------------------------------------
class nb_tb_relook_tests;

  static function bit owns(string test);
    return test inside {"achk_relook"};
  endfunction

  static function nb_tb_directed create(virtual nb_lsu_if vif, string test);
    nb_tb_achk_relook t = new(vif);
    return t;
  endfunction

endclass
