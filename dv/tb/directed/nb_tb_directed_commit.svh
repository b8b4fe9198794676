// ============================================================================
// nb_tb_directed_commit.svh : commit-ready counts at traps and flushes
// ============================================================================

// ----------------------------------------------------------------------------
// Head op committed in its first cycle at the head, younger ops allocated then
// ----------------------------------------------------------------------------
class nb_tb_commit_head extends nb_tb_head_base;

  localparam int OLDER      = 3;
  localparam int YOUNG_HOLD = 9;
  localparam int READY_WAIT = 20;

  localparam int WAIT_READY  = 0;
  localparam int WAIT_HEAD   = 1;
  localparam int WAIT_COMMIT = 2;

  int        head_of[$];
  int        young_of[$];
  bit        exact[$];
  bit [51:0] io_fault_vpn;

  int        phase;
  longint    ready_from;
  longint    head_from;
  bit        young_released;
  int        staged;
  int        reached;
  int        reached_exact;
  int        replay_checks;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    fault_hits = 1'b1;
  endfunction

  virtual function bit choose_knobs();
    cfg.alloc_every_cycle = 1'b1;
    return super.choose_knobs();
  endfunction

  function bit [63:0] warm_line(int r, int p);
    bit [63:0] line;
    line = fresh_line(r, p);
    warm_writable(line);
    return line;
  endfunction

  // Three loads, the head op, then the load held from issue, a store and two loads
  function void stage(bit [2:0] kind, bit [63:0] vaddr, bit [1:0] size, bit [7:0] func = 8'h0,
                      bit [3:0] io_cause = 4'h0);
    int head;
    begin_group();
    for (int i = 0; i < OLDER; i++) void'(add_load(warm_line(0, i) + 64'(8 * i)));
    head = add_head(kind, vaddr, size, func, next_data());
    if (io_cause != 0) expect_op_fault(head, io_cause);
    if (!program_ops[head].fault && !program_ops[head].is_fence())
      $fatal(1, "testbench: %s does not fault", program_ops[head].describe());
    head_of.push_back(head);
    exact.push_back(1'b0);
    young_of.push_back(add_load(warm_line(1, 0) + 16));
    void'(add_store(warm_line(1, 1) + 8));
    void'(add_load(warm_line(1, 2) + 24));
    void'(add_load(warm_line(2, 0) + 32));
    end_group();
  endfunction

  virtual function void build_program();
    bit [63:0] access;
    bit [63:0] io_fault;

    // An IO page that the DTLB answers with an access fault
    io_fault     = gen.fresh_pair();
    io_fault_vpn = io_fault[63:12];
    gen.pagemap.map(io_fault_vpn, gen.fresh_ppn(), 1'b1, `NB_TLB_ACCESS);
    access = gen.fault_region[1] + 64'h1000;

    // LR
    stage(`NB_OP_LR, access + 64'h8, `NB_SZ_DOUBLE);
    stage(`NB_OP_LR, access + 64'h50, `NB_SZ_WORD);
    stage(`NB_OP_LR, gen.io_page + 64'h8, `NB_SZ_DOUBLE, 8'h0, `NB_CAUSE_LD_ACCESS);
    stage(`NB_OP_LR, fresh_line(2, 1) + 64'h2, `NB_SZ_WORD);

    // SC and AMO
    stage(`NB_OP_SC, access + 64'h88, `NB_SZ_DOUBLE);
    stage(`NB_OP_SC, gen.io_page + 64'h48, `NB_SZ_WORD, 8'h0, `NB_CAUSE_ST_ACCESS);
    stage(`NB_OP_SC, fresh_line(2, 1) + 64'h6, `NB_SZ_WORD);
    stage(`NB_OP_AMO, access + 64'hC8, `NB_SZ_DOUBLE, {4'h0, `NB_AMO_ADD});
    stage(`NB_OP_AMO, gen.io_page + 64'h88, `NB_SZ_WORD, {4'h0, `NB_AMO_SWAP}, `NB_CAUSE_ST_ACCESS);
    stage(`NB_OP_AMO, fresh_line(2, 2) + 64'h3C, `NB_SZ_DOUBLE, {4'h0, `NB_AMO_MAXU});

    // IO loads and a plain load
    stage(`NB_OP_LOAD, io_fault + 64'h10, `NB_SZ_DOUBLE);
    stage(`NB_OP_LOAD, gen.io_page + 64'hFFC, `NB_SZ_DOUBLE);
    stage(`NB_OP_LOAD, access + 64'h108, `NB_SZ_WORD);

    // Fences, committed in the first cycle the counts cover them
    stage(`NB_OP_FENCE, 64'h0, `NB_SZ_DOUBLE, 8'h33);
    stage(`NB_OP_FENCE, 64'h0, `NB_SZ_DOUBLE, 8'hFF);
    stage(`NB_OP_FENCE_TSO, 64'h0, `NB_SZ_DOUBLE, 8'h33);
  endfunction

  // The DTLB model answers a faulting page as not IO
  task io_fault_driver();
    forever begin
      @(posedge vif.clk);
      #3;
      if (vif.rst) continue;
      if (tlb.request_valid[0] && tlb.request_vaddr[0][63:12] == io_fault_vpn)
        vif.m_tlb0_resp_io = 1'b1;
      if (tlb.request_valid[1] && tlb.request_vaddr[1][63:12] == io_fault_vpn)
        vif.m_tlb1_resp_io = 1'b1;
    end
  endtask

  virtual task body();
    fork
      io_fault_driver();
    join_none
    super.body();
  endtask

  // --------------------------------------------------------------------------
  // Groups
  // --------------------------------------------------------------------------
  virtual function void start_group(int index);
    int head;
    head = head_of[index];
    rob.held_ops.delete();
    repeat (group_last[index] - head) rob.held_ops.push_front(rob.ops.pop_back());
    rob.fetch_after = head;
    rob.commit_stop = group_first[index];
    for (int i = group_first[index]; i <= head; i++) release_op(i, cycle + 2);
    phase          = WAIT_READY;
    ready_from     = -1;
    head_from      = -1;
    young_released = 1'b0;
    staged++;
  endfunction

  virtual function void group_cycle(int index, longint t);
    int        head;
    nb_tb_inst young;
    head = head_of[index];

    // The older loads commit together, the head op a cycle later. A head op that the count
    // covers behind them must commit in its first cycle at the head, any other in the first
    // cycle the count covers it.
    case (phase)
      WAIT_READY: begin
        if (vif.m_cready_lq < OLDER) ready_from = -1;
        else if (ready_from < 0) ready_from = cycle;
        if (vif.m_cready_lq > OLDER || (ready_from >= 0 && cycle - ready_from >= READY_WAIT)) begin
          exact[index]    = vif.m_cready_lq > OLDER;
          rob.commit_stop = head;
          phase           = WAIT_HEAD;
        end
      end
      WAIT_HEAD:
        if (rob.window.size() > 0 && rob.window[0].op.index == head) begin
          rob.commit_stop = -1;
          head_from       = cycle + 1;
          phase           = WAIT_COMMIT;
        end
      default: ;
    endcase

    // The first younger load is held from issue, the others go at once
    young = live(young_of[index]);
    if (!young_released && young != null) begin
      young_released = 1'b1;
      release_op(young_of[index], young.alloc_cycle + YOUNG_HOLD);
      for (int i = young_of[index] + 1; i <= group_last[index]; i++)
        release_op(i, young.alloc_cycle + 1);
    end
  endfunction

  virtual function void committed(nb_tb_inst inst);
    int allocated;
    super.committed(inst);
    if (group < 0 || group >= head_of.size() || inst.op.index != head_of[group]) return;
    allocated = $countones(vif.s_alloc_valid);
    $display("group %0d: %s committed in cycle %0d, at the head from cycle %0d, %0d ops allocated%s",
             group, inst.op.describe(), cycle, head_from, allocated,
             nb_tb_pick(exact[group], ", counted before it reached the head", ""));
    if (allocated == 0 || (exact[group] && cycle != head_from)) begin
      nb_tb_fail($sformatf("group %0d: %s did not commit with an allocation in %s", group,
                           inst.op.describe(), nb_tb_pick(exact[group],
                           "its first cycle at the head", "the first cycle the count covered it")));
      return;
    end
    reached++;
    if (exact[group]) reached_exact++;
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  function bit touches(nb_tb_inst inst, bit [`NB_LINE_W-1:0] line);
    if (!inst.op.is_load() || !inst.has_value) return 1'b0;
    return line_of(inst.op.vaddr()) == line ||
           line_of(inst.op.vaddr() + 64'(inst.op.bytes() - 1)) == line;
  endfunction

  // A replay read is sent only for a load that has executed
  function void check_replay_read();
    bit [`NB_LINE_W-1:0] line;
    if (!vif.m_l1rp_req_valid || vif.m_l1rp_req_kind != `NB_RKIND_REPLAY) return;
    replay_checks++;
    line = vif.m_l1rp_req_addr[`NB_PA_W-1:6];
    foreach (rob.window[i]) if (touches(rob.window[i], line)) return;
    foreach (previous[i]) if (touches(previous[i], line)) return;
    nb_tb_fail($sformatf("cycle %0d: replay read at %h, which no executed load in the window touches",
                         cycle, vif.m_l1rp_req_addr));
  endfunction

  virtual function void every_cycle();
    check_replay_read();
    super.every_cycle();
  endfunction

  virtual task final_check();
    super.final_check();
    $display("head commits: %0d of %0d groups reached the case, %0d in the first cycle at the head, %0d replay reads checked",
             reached, staged, reached_exact, replay_checks);
    if (reached < staged)
      nb_tb_fail($sformatf("only %0d of %0d groups reached the case", reached, staged));
    if (reached_exact == 0) nb_tb_fail("no head op committed in its first cycle at the head");
  endtask

endclass

// ----------------------------------------------------------------------------
// Counts in the second cycle after a flush of ready wrong-path entries
// ----------------------------------------------------------------------------
class nb_tb_flush_cready extends nb_tb_directed;

  localparam int KIND_LOADS  = 0;
  localparam int KIND_STORES = 1;
  localparam int KIND_MIXED  = 2;
  localparam int WRONG_PATH  = 3;
  localparam int KEEP_AFTER  = 4;

  int        kind_of[$];
  bit        keep_of[$];
  int        delay_of[$];

  nb_tb_op   wrong_ops[$];
  int        first_wrong;
  bit [7:0]  branch_tag;
  longint    flush_due;
  longint    flushed_at;
  int        count_before[2];
  int        kept[2];
  int        staged;
  int        reached;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function bit choose_knobs();
    cfg.alloc_every_cycle = 1'b1;
    return super.choose_knobs();
  endfunction

  function bit [63:0] warm_line(int r, int p);
    bit [63:0] line;
    line = fresh_line(r, p);
    warm_va(line);
    return line;
  endfunction

  function int add_kind(bit store, int r, int p);
    if (store) return add_store(warm_line(r, p) + 8);
    return add_load(warm_line(r, p) + 16);
  endfunction

  // One op, the branch after it, and three wrong-path ops
  virtual function void build_program();
    for (int kind = KIND_LOADS; kind <= KIND_MIXED; kind++)
      for (int keep = 0; keep < 2; keep++)
        for (int delay = 16; delay <= 19; delay++) begin
          begin_group();
          void'(add_kind(kind == KIND_STORES || (kind == KIND_MIXED && keep == 0), 0, delay % 3));
          for (int w = 0; w < WRONG_PATH; w++)
            void'(add_kind(kind == KIND_STORES || (kind == KIND_MIXED && w == 1), 1 + w % 2,
                           (delay + w) % 3));
          end_group();
          kind_of.push_back(kind);
          keep_of.push_back(keep);
          delay_of.push_back(delay);
        end
  endfunction

  // Sent after the ROB has driven the cycle, never with an allocation
  task flush_driver();
    nb_tb_inst target;
    forever begin
      @(posedge vif.clk);
      #3;
      if (vif.rst || flush_due < 0 || flushed_at >= 0 || cycle < flush_due) continue;
      if (vif.s_alloc_valid != '0 || vif.s_flush_valid) continue;
      target = live(first_wrong);
      if (target == null) continue;
      count_before[0] = vif.m_cready_lq;
      count_before[1] = vif.m_cready_sq;
      rob.flush(target.tag);
      flushed_at = cycle;
    end
  endtask

  virtual task body();
    fork
      flush_driver();
    join_none
    super.body();
  endtask

  // --------------------------------------------------------------------------
  // Groups
  // --------------------------------------------------------------------------
  virtual function void start_group(int index);
    first_wrong = group_first[index] + 1;
    wrong_ops.delete();
    repeat (WRONG_PATH) wrong_ops.push_front(rob.ops.pop_back());
    release_group(index, cycle + 2);
    rob.commit_stop = keep_of[index] ? group_first[index] : first_wrong;
    flush_due       = -1;
    flushed_at      = -1;
    staged++;
  endfunction

  virtual function void group_cycle(int index, longint t);
    nb_tb_inst kept_inst;
    string     where;

    // The branch takes the tag after the first op, the wrong path follows
    if (flush_due < 0 && live(group_first[index]) != null) begin
      branch_tag   = rob.next_tag;
      rob.next_tag = branch_tag + 8'd1;
      flush_due    = cycle + delay_of[index];
      while (wrong_ops.size() > 0) rob.ops.push_back(wrong_ops.pop_front());
    end

    // Once the first op has committed the branch is the oldest instruction
    if (flushed_at < 0 && committed_at.exists(group_first[index]) &&
        committed_at[group_first[index]] >= group_started) begin
      fake_head    = branch_tag;
      fake_head_on = 1'b1;
    end

    if (flushed_at < 0) return;
    where = $sformatf("group %0d, flush in cycle %0d", index, flushed_at);
    if (cycle == flushed_at + 1 && (vif.m_cready_lq != 0 || vif.m_cready_sq != 0))
      nb_tb_fail($sformatf("%s: commit-ready counts LQ %0d SQ %0d in the cycle after", where,
                           vif.m_cready_lq, vif.m_cready_sq));

    // Entries kept by the flush, the ones allocated in this cycle left out
    if (cycle == flushed_at + 2) begin
      kept = '{0, 0};
      foreach (rob.window[i]) begin
        if (rob.window[i].alloc_cycle >= cycle) continue;
        if (rob.window[i].op.takes_lq()) kept[0]++;
        if (rob.window[i].op.takes_sq()) kept[1]++;
      end
      $display("%s: counts LQ %0d SQ %0d before, LQ %0d SQ %0d two cycles after, %0d and %0d kept, %0d ops allocated",
               where, count_before[0], count_before[1], vif.m_cready_lq, vif.m_cready_sq, kept[0], kept[1],
               $countones(vif.s_alloc_valid));
      if (vif.m_cready_lq > kept[0] || vif.m_cready_sq > kept[1])
        nb_tb_fail($sformatf("%s: commit-ready counts LQ %0d SQ %0d in the second cycle after, with %0d and %0d entries kept",
                             where, vif.m_cready_lq, vif.m_cready_sq, kept[0], kept[1]));
      if (vif.s_alloc_valid != '0 && count_before[0] + count_before[1] >= 2 &&
          (kind_of[index] != KIND_STORES || count_before[1] >= 2) &&
          (kind_of[index] != KIND_LOADS || count_before[0] >= 2))
        reached++;
      else
        nb_tb_fail($sformatf("%s: not staged, counts LQ %0d SQ %0d before, %0d ops allocated",
                             where, count_before[0], count_before[1], $countones(vif.s_alloc_valid)));
    end

    // The branch commits, then the refetched ops may
    if (cycle == flushed_at + KEEP_AFTER) begin
      fake_head_on    = 1'b0;
      rob.commit_stop = -1;
    end
  endfunction

  virtual task final_check();
    $display("flush counts: %0d of %0d groups reached the case", reached, staged);
    if (reached < staged)
      nb_tb_fail($sformatf("only %0d of %0d groups reached the case", reached, staged));
  endtask

endclass

// ----------------------------------------------------------------------------
// Test names
// ----------------------------------------------------------------------------
class nb_tb_commit_tests;

  static function bit owns(string test);
    return test inside {"head_commit_alloc", "flush_cready"};
  endfunction

  static function nb_tb_directed create(virtual nb_lsu_if vif, string test);
    case (test)
      "head_commit_alloc": begin nb_tb_commit_head t = new(vif); return t; end
      default:             begin nb_tb_flush_cready t = new(vif); return t; end
    endcase
  endfunction

endclass
