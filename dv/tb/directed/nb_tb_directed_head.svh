// ============================================================================
// nb_tb_directed_head.svh : head operations, faults and registers
// ============================================================================

// ----------------------------------------------------------------------------
// Line write with its answer
// ----------------------------------------------------------------------------
class nb_tb_head_write;
  longint              cycle;
  longint              answered;
  bit [1:0]            code;
  bit [`NB_LINE_W-1:0] line;
  bit [511:0]          data;
  bit [63:0]           mask;
  bit                  unlock;
  bit                  uncached;
endclass

// ----------------------------------------------------------------------------
// Monitors and helpers shared by the head-operation tests
// ----------------------------------------------------------------------------
class nb_tb_head_base extends nb_tb_directed;

  localparam int     HOLD         = 16;
  localparam int     LOCK_LIMIT   = 68;
  localparam int     SC_SURE      = 56;
  localparam int     SC_EXPIRED   = 80;
  localparam int     RECORD_DELAY = 8;

  // Replay-port requests of head ops, per op index
  longint            read_at[int];
  longint            answer_at[int];
  int                device_reads[int];
  int                replay_reads[bit [`NB_LINE_W-1:0]];

  // Late results and performed stores
  longint            late_at[int];
  int                tracked[$];
  longint            performed_at[int];
  nb_tb_head_write   in_flight[$];
  nb_tb_head_write   unlocks[$];
  int                misses;

  // Head hold with an older tag shown to the LSU
  int                hold_op;
  longint            hold_end;
  int                holds_checked;

  // Flush requested by a test, sent at the first legal cycle
  int                flush_op;
  longint            flush_at;
  longint            flush_sent_at;

  // Expected SC results, -1 when either is allowed
  int                sc_expect[int];
  int                sc_lr[int];

  // Oldest-fault register
  bit                fault_listed[int];
  bit                good_ppn[bit [`NB_PA_W-13:0]];
  bit                check_reads;
  bit                fault_hits;
  bit                load_request[2];
  nb_tb_inst         previous[$];
  longint            trap_at;
  int                fault_checks;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
    hold_op   = -1;
    flush_op  = -1;
    trap_at   = -10;
  endfunction

  // --------------------------------------------------------------------------
  // Program building
  // --------------------------------------------------------------------------
  function int add_head(bit [2:0] kind, bit [63:0] vaddr, bit [1:0] size,
                        bit [7:0] func = 8'h0, bit [63:0] data = 64'h0, bit aq = 1'b0,
                        bit rl = 1'b0);
    int index;
    index = add_op(kind, vaddr, size, 0, kind != `NB_OP_FENCE && kind != `NB_OP_FENCE_TSO &&
                   kind != `NB_OP_LOAD && size == `NB_SZ_WORD);
    program_ops[index].func = func;
    program_ops[index].aq   = aq;
    program_ops[index].rl   = rl;
    if (program_ops[index].uses_store_port()) program_ops[index].data = data;
    exact_fault(program_ops[index]);
    return index;
  endfunction

  function int add_fence(bit [7:0] sets);
    return add_head(`NB_OP_FENCE, 64'h0, `NB_SZ_DOUBLE, sets);
  endfunction

  function int add_fence_tso();
    return add_head(`NB_OP_FENCE_TSO, 64'h0, `NB_SZ_DOUBLE, 8'h33);
  endfunction

  // Both memories start from the same value at the address
  function void preset(bit [63:0] vaddr, bit [63:0] value, int bytes);
    bit [`NB_PA_W-1:0] paddr;
    for (int i = 0; i < bytes; i++) begin
      paddr = golden.paddr_of(vaddr + i);
      l1d.mem.write(paddr, value[8*i+:8]);
      golden.mem.write(paddr, value[8*i+:8]);
    end
  endfunction

  function void warm_writable(bit [63:0] vaddr);
    bit [`NB_PA_W-1:0] paddr;
    paddr = golden.paddr_of(vaddr);
    l1d.resident[paddr[`NB_PA_W-1:6]] = 1'b1;
    l1d.writable[paddr[`NB_PA_W-1:6]] = 1'b1;
  endfunction

  function bit [`NB_LINE_W-1:0] line_of(bit [63:0] vaddr);
    bit [`NB_PA_W-1:0] paddr;
    paddr = golden.paddr_of(vaddr);
    return paddr[`NB_PA_W-1:6];
  endfunction

  function void track(int index);
    tracked.push_back(index);
  endfunction

  // One cause and address per faulting half, the low half first. When both halves fault, the
  // register may show either.
  function void exact_fault(nb_tb_op op);
    bit [63:0]         start[2];
    bit [`NB_PA_W-1:0] paddr;
    bit                io;
    bit [1:0]          fault;
    bit                store;
    if (!op.fault) return;
    store = op.kind != `NB_OP_LOAD && op.kind != `NB_OP_LR;
    fault_listed[op.index] = 1'b1;
    op.fault_cause.delete();
    op.fault_vaddr.delete();
    if (op.is_atomic() && (op.vaddr() & 64'(op.bytes() - 1)) != 0) begin
      op.fault_cause.push_back(store ? `NB_CAUSE_ST_MISALIGN : `NB_CAUSE_LD_MISALIGN);
      op.fault_vaddr.push_back(op.vaddr());
      return;
    end

    start[0] = op.vaddr();
    start[1] = {start[0][63:6] + 58'd1, 6'h0};
    for (int h = 0; h < (op.crosses_line() ? 2 : 1); h++) begin
      if (!nb_tb_pagemap::canonical(start[h])) fault = `NB_TLB_PAGE;
      else gen.pagemap.translate(start[h], paddr, io, fault);
      if (fault != `NB_TLB_OK) begin
        op.fault_cause.push_back(gen.cause_of(fault, store));
        op.fault_vaddr.push_back(start[h]);
      end
    end
  endfunction

  function void expect_op_fault(int index, bit [3:0] cause);
    program_ops[index].fault = 1'b1;
    program_ops[index].fault_cause.delete();
    program_ops[index].fault_vaddr.delete();
    program_ops[index].fault_cause.push_back(cause);
    program_ops[index].fault_vaddr.push_back(program_ops[index].vaddr());
    fault_listed[index] = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Scheduling
  // --------------------------------------------------------------------------
  // The LSU sees an older head tag until the op has waited HOLD cycles
  function void hold_head(int index);
    fake_head    = rob.next_tag;
    fake_head_on = 1'b1;
    rob.next_tag = fake_head + 8'd1;
    hold_op      = index;
    hold_end     = -1;
  endfunction

  function void end_hold();
    if (hold_op < 0) return;
    if (hold_end < 0) begin
      if (program_ops[hold_op].is_fence()) hold_end = cycle + HOLD;
      else if (issued_at.exists(hold_op)) hold_end = issued_at[hold_op] + HOLD;
    end
    if (hold_end >= 0 && cycle >= hold_end) begin
      fake_head_on = 1'b0;
      hold_op      = -1;
      holds_checked++;
    end
  endfunction

  function void request_flush(int index, longint at);
    flush_op = index;
    flush_at = at;
  endfunction

  // The DTLB model may answer a fault as a miss, which would delay the record by a walk
  function void hit_on_fault();
    if (vif.m_tlb0_resp_fault != `NB_TLB_OK) vif.m_tlb0_resp_hit = 1'b1;
    if (vif.m_tlb1_resp_fault != `NB_TLB_OK) vif.m_tlb1_resp_hit = 1'b1;
    if (vif.m_tlb2_resp_fault != `NB_TLB_OK) vif.m_tlb2_resp_hit = 1'b1;
  endfunction

  // Sent after the ROB has driven the cycle, never with an allocation or at the head
  task flush_driver();
    nb_tb_inst target;
    forever begin
      @(posedge vif.clk);
      #3;
      if (!vif.rst && fault_hits) hit_on_fault();
      if (vif.rst || flush_op < 0 || cycle < flush_at) continue;
      if (vif.s_alloc_valid != '0 || vif.s_flush_valid) continue;
      target = live(flush_op);
      flush_op = -1;
      if (target == null || vif.s_head_tag == target.tag) continue;
      rob.flush(target.tag);
      flush_sent_at = cycle;
      flush_sent(target);
    end
  endtask

  virtual function void flush_sent(nb_tb_inst target);
  endfunction

  virtual task body();
    fork
      flush_driver();
    join_none
    super.body();
  endtask

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  function nb_tb_inst find_any(bit [7:0] tag);
    nb_tb_inst inst;
    inst = rob.find(tag);
    if (inst != null) return inst;
    foreach (previous[i]) if (previous[i].tag == tag) return previous[i];
    return null;
  endfunction

  // A locked or uncached read belongs to the op at the head, on its own line
  function void note_replay_port();
    nb_tb_inst inst;
    bit [`NB_LINE_W-1:0] line;
    int index;
    if (!vif.m_l1rp_req_valid) return;
    line = vif.m_l1rp_req_addr[`NB_PA_W-1:6];
    if (vif.m_l1rp_req_kind == `NB_RKIND_REPLAY) begin
      if (!replay_reads.exists(line)) replay_reads[line] = 0;
      replay_reads[line]++;
      return;
    end
    inst = find_any(vif.s_head_tag);
    if (fake_head_on || inst == null) begin
      nb_tb_fail($sformatf("replay-port read kind %0d at %h while head tag %h names no memory op",
                           vif.m_l1rp_req_kind, vif.m_l1rp_req_addr, vif.s_head_tag));
      return;
    end
    index = inst.op.index;
    if (inst.op.fault) begin
      nb_tb_fail($sformatf("replay-port read kind %0d for faulting %s", vif.m_l1rp_req_kind,
                           inst.op.describe()));
      return;
    end
    if (!(inst.op.kind inside {`NB_OP_LR, `NB_OP_AMO} &&
          vif.m_l1rp_req_kind == `NB_RKIND_LOCKED) &&
        !(inst.op.kind == `NB_OP_LOAD && inst.op.io && vif.m_l1rp_req_kind == `NB_RKIND_UNCACHED))
      nb_tb_fail($sformatf("replay-port read kind %0d while %s is at the head",
                           vif.m_l1rp_req_kind, inst.op.describe()));
    else if (line != line_of(inst.op.vaddr()))
      nb_tb_fail($sformatf("replay-port read of line %h for %s at line %h", line,
                           inst.op.describe(), line_of(inst.op.vaddr())));
    if (!read_at.exists(index)) read_at[index] = cycle;
    answer_at[index] = cycle + 2;
    if (vif.m_l1rp_req_kind == `NB_RKIND_UNCACHED && !vif.m_l1rp_req_mshr_valid) begin
      if (!device_reads.exists(index)) device_reads[index] = 0;
      device_reads[index]++;
    end
  endfunction

  function void note_late();
    nb_tb_inst inst;
    if (!vif.m_late_valid) return;
    inst = find_any(vif.m_late_tag);
    if (inst == null) return;
    if (!late_at.exists(inst.op.index)) late_at[inst.op.index] = cycle;
  endfunction

  // A store is performed by the first done write holding all of its bytes
  function bit holds_store(nb_tb_head_write write, nb_tb_op op);
    bit [`NB_PA_W-1:0] paddr;
    for (int i = 0; i < op.bytes(); i++) begin
      paddr = golden.paddr_of(op.vaddr() + i);
      if (paddr[`NB_PA_W-1:6] != write.line || !write.mask[paddr[5:0]] ||
          write.data[8*paddr[5:0]+:8] != op.data[8*i+:8])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function void note_writes();
    nb_tb_head_write write;
    if (vif.m_l1wr_resp_valid && in_flight.size() > 0) begin
      write          = in_flight.pop_front();
      write.answered = cycle;
      write.code     = vif.m_l1wr_resp_code;
      if (write.code != `NB_WRESP_DONE) misses++;
      if (write.code == `NB_WRESP_DONE) begin
        foreach (tracked[i])
          if (!performed_at.exists(tracked[i]) && committed_at.exists(tracked[i]) &&
              holds_store(write, program_ops[tracked[i]]))
            performed_at[tracked[i]] = cycle;
      end
    end
    if (!vif.m_l1wr_req_valid) return;
    write          = new();
    write.cycle    = cycle;
    write.answered = -1;
    write.line     = vif.m_l1wr_req_line;
    write.data     = vif.m_l1wr_req_data;
    write.mask     = vif.m_l1wr_req_mask;
    write.unlock   = vif.m_l1wr_req_unlock;
    write.uncached = vif.m_l1wr_req_uncached;
    in_flight.push_back(write);
    if (write.unlock) unlocks.push_back(write);
    if (fake_head_on && hold_op >= 0 && !program_ops[hold_op].is_fence() &&
        (write.unlock || write.line == line_of(program_ops[hold_op].vaddr())))
      nb_tb_fail($sformatf("line write to %h for %s before it reached the head", write.line,
                           program_ops[hold_op].describe()));
  endfunction

  // Nothing of the held op may complete while an older tag is at the head
  function void check_hold();
    nb_tb_inst inst;
    if (!fake_head_on || hold_op < 0) return;
    inst = live(hold_op);
    if (inst == null) return;
    if (vif.m_cready_lq != 0)
      nb_tb_fail($sformatf("commit-ready LQ count %0d while %s waits behind head tag %h",
                           vif.m_cready_lq, inst.op.describe(), fake_head));
    if (vif.m_late_valid && vif.m_late_tag == inst.tag)
      nb_tb_fail($sformatf("late result for %s before it reached the head", inst.op.describe()));
  endfunction

  // The register names a faulting op with exactly its cause and address
  function void check_fault_register();
    nb_tb_inst inst;
    if (cycle == trap_at + 1 && vif.m_fault_valid)
      nb_tb_fail($sformatf("oldest-fault register still holds tag %h after its op committed",
                           vif.m_fault_tag));
    if (!vif.m_fault_valid) return;
    inst = find_any(vif.m_fault_tag);
    if (inst == null) begin
      nb_tb_fail($sformatf("oldest-fault register names tag %h, which is not in the window",
                           vif.m_fault_tag));
      return;
    end
    if (!inst.op.fault) begin
      nb_tb_fail($sformatf("oldest-fault register names %s, which does not fault",
                           inst.op.describe()));
      return;
    end
    fault_checks++;
    if (!fault_listed.exists(inst.op.index)) exact_fault(inst.op);
    if (!inst.op.allows_fault(vif.m_fault_cause, vif.m_fault_vaddr))
      nb_tb_fail($sformatf("oldest-fault register for %s: cause %0d address %h, expected %s",
                           inst.op.describe(), vif.m_fault_cause, vif.m_fault_vaddr,
                           inst.op.fault_list()));
  endfunction

  // Load-port reads that were not killed must use a good translation
  function void check_load_reads();
    bit                 request[2];
    bit                 kill[2];
    bit [`NB_PA_W-13:0] ppn[2];
    request[0] = vif.m_l1ld0_req_valid;
    request[1] = vif.m_l1ld1_req_valid;
    kill[0]    = vif.m_l1ld0_tag_kill;
    kill[1]    = vif.m_l1ld1_tag_kill;
    ppn[0]     = vif.m_l1ld0_tag_ppn;
    ppn[1]     = vif.m_l1ld1_tag_ppn;
    for (int p = 0; p < 2; p++) begin
      if (check_reads && load_request[p] && !kill[p] && !good_ppn.exists(ppn[p]))
        nb_tb_fail($sformatf("load port %0d read page %h, which no good translation gives", p,
                             ppn[p]));
      load_request[p] = request[p];
    end
    if (check_reads && ((vif.m_l1ld0_resp_valid && vif.m_l1ld0_resp_code == `NB_RESP_MISS) ||
                        (vif.m_l1ld1_resp_valid && vif.m_l1ld1_resp_code == `NB_RESP_MISS) ||
                        (vif.m_l1rp_resp_valid && vif.m_l1rp_resp_code == `NB_RESP_MISS)))
      nb_tb_fail("an L1D read allocated an MSHR where every good line is resident");
  endfunction

  virtual function void committed(nb_tb_inst inst);
    if (inst.op.fault) trap_at = cycle;
  endfunction

  virtual function void every_cycle();
    note_replay_port();
    note_late();
    note_writes();
    check_hold();
    check_fault_register();
    check_load_reads();
    end_hold();
    previous = rob.window;
  endfunction

  // --------------------------------------------------------------------------
  // Checks at the end
  // --------------------------------------------------------------------------
  function longint latest_performed(int first, int last);
    longint latest;
    latest = -1;
    for (int i = first; i <= last; i++) begin
      if (program_ops[i].kind != `NB_OP_STORE) continue;
      if (!performed_at.exists(i)) begin
        nb_tb_fail($sformatf("%s was never performed by a line write", program_ops[i].describe()));
        continue;
      end
      if (performed_at[i] > latest) latest = performed_at[i];
    end
    return latest;
  endfunction

  // Success only while the reservation is sure to stand, failure once it has expired
  function void expect_sc_in_time(int sc, int lr);
    sc_expect[sc] = -2;
    sc_lr[sc]     = lr;
  endfunction

  function void check_sc_results();
    int expected;
    foreach (sc_expect[sc]) begin
      expected = sc_expect[sc];
      if (!committed_at.exists(sc)) begin
        nb_tb_fail($sformatf("%s never committed", program_ops[sc].describe()));
        continue;
      end
      if (expected == -2) begin
        if (!answer_at.exists(sc_lr[sc]) || !late_at.exists(sc)) begin
          nb_tb_fail($sformatf("%s has no LR read or no late result", program_ops[sc].describe()));
          continue;
        end
        if (late_at[sc] - answer_at[sc_lr[sc]] <= SC_SURE) expected = 0;
        else if (late_at[sc] - answer_at[sc_lr[sc]] >= SC_EXPIRED) expected = 1;
        else expected = -1;
      end
      if (expected >= 0 && committed_value[sc] != 64'(expected))
        nb_tb_fail($sformatf("%s returned %0d, expected %0d", program_ops[sc].describe(),
                             committed_value[sc], expected));
    end
  endfunction

  // Every lock is released by its SC or within the timeout
  function void check_unlock_after(int lr);
    bit [`NB_LINE_W-1:0] line;
    line = line_of(program_ops[lr].vaddr());
    if (!answer_at.exists(lr)) begin
      nb_tb_fail($sformatf("%s never sent its locked read", program_ops[lr].describe()));
      return;
    end
    foreach (unlocks[i])
      if (unlocks[i].line == line && unlocks[i].cycle > answer_at[lr] - 2) begin
        if (unlocks[i].cycle > answer_at[lr] + LOCK_LIMIT)
          nb_tb_fail($sformatf("unlock of %s sent %0d cycles after its read was answered",
                               program_ops[lr].describe(), unlocks[i].cycle - answer_at[lr]));
        return;
      end
    nb_tb_fail($sformatf("the lock of %s was never released", program_ops[lr].describe()));
  endfunction

  virtual task final_check();
    check_sc_results();
    if (l1d.locked)
      nb_tb_fail($sformatf("line %h is still locked at the end", l1d.locked_line));
  endtask

endclass

// ----------------------------------------------------------------------------
// Every head operation with exact results and order
// ----------------------------------------------------------------------------
class nb_tb_head_ops extends nb_tb_head_base;

  localparam int KIND_PLAIN      = 0;
  localparam int KIND_FENCE      = 1;
  localparam int KIND_BARRIER    = 2;
  localparam int KIND_DRAIN      = 3;
  localparam int KIND_LATE_SC    = 4;
  localparam int KIND_INVALIDATE = 5;
  localparam int KIND_IO_MISS    = 6;

  localparam int SLOW_DRAIN = 10;

  localparam bit [7:0] FENCE_SETS[8] = '{8'h33, 8'h11, 8'h22, 8'hFF, 8'h12, 8'h21, 8'hC3, 8'h3C};

  int  kind[$];
  int  first_old[$];
  int  last_old[$];
  int  head_of[$];
  int  other_of[$];
  bit  held[$];
  int  inv_mode[$];
  bit [63:0] inv_line[$];
  bit  armed;
  bit  reservation;
  int  young_group[int];
  int  io_loads[$];
  bit  io_miss_path[$];

  function new(virtual nb_lsu_if vif, bit reservation);
    super.new(vif);
    this.reservation = reservation;
  endfunction

  function void add_group(int group_kind, int head, bit hold, int old_first = -1,
                          int old_last = -2, int other = -1);
    kind.push_back(group_kind);
    head_of.push_back(head);
    held.push_back(hold);
    first_old.push_back(old_first);
    last_old.push_back(old_last);
    other_of.push_back(other);
    inv_mode.push_back(0);
    inv_line.push_back(64'h0);
    io_miss_path.push_back(1'b0);
  endfunction

  function bit [63:0] warm_line(int r, int p);
    bit [63:0] line;
    line = fresh_line(r, p);
    warm_va(line);
    return line;
  endfunction

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------
  virtual function void build_program();
    bit [63:0] line;
    bit [63:0] other;
    bit [63:0] third;
    int        lr;
    int        sc;
    int        head;
    int        first;
    int        young[$];

    if (reservation) begin
      // LR, then the SC after an invalidation of the reserved line, of another line, or of
      // none. With nothing between them the lock holds the invalidation of the reserved line
      // back until the SC, so every SC succeeds in time. In the last three groups an AMO
      // elsewhere comes between them, and its unlock of the reserved line clears the
      // reservation, so the SC fails whatever is invalidated.
      for (int g = 0; g < 6; g++) begin
        line  = warm_line(2, 1);
        other = warm_line(2, 2);
        third = warm_line(0, 2);
        begin_group();
        lr = add_head(`NB_OP_LR, line + 8, `NB_SZ_DOUBLE);
        if (g >= 3) void'(add_head(`NB_OP_AMO, other, `NB_SZ_DOUBLE, {4'h0, `NB_AMO_ADD}, 64'd5));
        sc = add_head(`NB_OP_SC, line + 8, `NB_SZ_DOUBLE, 8'h0, next_data());
        void'(add_load(line + 8));
        end_group();
        add_group(KIND_INVALIDATE, lr, 1'b0, -1, -2, sc);
        inv_mode[$] = g % 3;
        inv_line[$] = (g % 3 == 1) ? third : line;
        if (g >= 3) sc_expect[sc] = 1;
        else expect_sc_in_time(sc, lr);
      end
      return;
    end

    // SC with no reservation since reset
    line = warm_line(0, 0);
    begin_group();
    sc = add_head(`NB_OP_SC, line + 8, `NB_SZ_DOUBLE, 8'h0, next_data());
    end_group();
    add_group(KIND_PLAIN, sc, 1'b1);
    sc_expect[sc] = 1;

    // Fences alone, held behind an older head tag
    foreach (FENCE_SETS[f]) begin
      begin_group();
      head = add_fence(FENCE_SETS[f]);
      void'(add_load(warm_line(1, 0) + 16));
      end_group();
      add_group(KIND_PLAIN, head, 1'b1);
    end
    begin_group();
    head = add_fence_tso();
    void'(add_load(warm_line(1, 0) + 24));
    end_group();
    add_group(KIND_PLAIN, head, 1'b1);

    // Fences behind committed stores that miss
    foreach (FENCE_SETS[f]) begin
      begin_group();
      first = add_store(fresh_line(2, f % 3) + 8);
      void'(add_store(fresh_line(0, (f + 1) % 3) + 16, `NB_SZ_WORD));
      track(first);
      track(first + 1);
      head = add_fence(FENCE_SETS[f]);
      void'(add_load(warm_line(1, 1) + 8));
      track(add_store(warm_line(1, 1) + 32));
      end_group();
      add_group(KIND_FENCE, head, 1'b0, first, first + 1);
    end

    // FENCE.TSO between a missing older store and younger stores that would go first
    for (int g = 0; g < 6; g++) begin
      line  = fresh_line(2, g % 3);
      other = warm_line(0, g % 3);
      l1d.writable[line_of(other)] = 1'b1;
      begin_group();
      first = add_store(line + 8);
      track(first);
      head  = add_fence_tso();
      young.delete();
      young.push_back(add_store(other + 8));
      young.push_back(add_store(line + 24, (g % 2) ? `NB_SZ_WORD : `NB_SZ_DOUBLE));
      if (g >= 3) young.push_back(add_store(other + 40, `NB_SZ_HALF));
      foreach (young[y]) begin
        track(young[y]);
        young_group[young[y]] = kind.size();
      end
      end_group();
      add_group(KIND_BARRIER, head, 1'b0, first, first);
    end

    // LR and SC pairs, held behind an older head tag, every aq and rl
    for (int g = 0; g < 8; g++) begin
      bit [1:0] size;
      size = (g % 2) ? `NB_SZ_WORD : `NB_SZ_DOUBLE;
      line = warm_line(g % 3, 1);
      if (g % 3 == 0) l1d.writable.delete(line_of(line));
      begin_group();
      lr = add_head(`NB_OP_LR, line + 16, size, 8'h0, 64'h0, g[1], g[2]);
      sc = add_head(`NB_OP_SC, (g >= 4) ? line + 48 : line + 16, size, 8'h0, next_data(), g[2],
                    g[1]);
      void'(add_load(line + 16, size));
      end_group();
      add_group(KIND_PLAIN, lr, 1'b1);
      expect_sc_in_time(sc, lr);
    end

    // SC to another line than the reservation
    for (int g = 0; g < 2; g++) begin
      line  = warm_line(0, 1);
      other = warm_line(1, 2);
      begin_group();
      lr = add_head(`NB_OP_LR, line, `NB_SZ_DOUBLE);
      sc = add_head(`NB_OP_SC, other + 8 * g, `NB_SZ_DOUBLE, 8'h0, next_data());
      void'(add_load(other + 8 * g));
      end_group();
      add_group(KIND_PLAIN, lr, 1'b0);
      sc_expect[sc] = 1;
    end

    // SC long after its LR, when the lock timeout has cleared the reservation
    for (int g = 0; g < 2; g++) begin
      line = warm_line(1, 2);
      begin_group();
      lr = add_head(`NB_OP_LR, line + 32, `NB_SZ_WORD);
      sc = add_head(`NB_OP_SC, line + 32, `NB_SZ_WORD, 8'h0, next_data());
      end_group();
      add_group(KIND_LATE_SC, lr, 1'b0, -1, -2, sc);
      sc_expect[sc] = 1;
    end

    build_amos();

    // LR, AMO and IO load behind committed stores that miss
    for (int g = 0; g < 6; g++) begin
      line = warm_line(0, 0);
      begin_group();
      first = add_store(fresh_line(2, 0) + 8 * (g % 8));
      void'(add_store(fresh_line(2, 1) + 8));
      track(first);
      track(first + 1);
      case (g % 3)
        0: begin
          head = add_head(`NB_OP_LR, line, `NB_SZ_DOUBLE);
          expect_sc_in_time(add_head(`NB_OP_SC, line, `NB_SZ_DOUBLE, 8'h0, next_data()), head);
        end
        1: head = add_head(`NB_OP_AMO, line + 8, `NB_SZ_WORD, {4'h0, `NB_AMO_XOR},
                           64'hFFFF_0000_FFFF_0000);
        default: begin
          head = add_load(gen.io_page + 64'(64 * g), `NB_SZ_DOUBLE);
          io_loads.push_back(head);
        end
      endcase
      end_group();
      add_group(KIND_DRAIN, head, 1'b0, first, first + 1);
    end

    // IO loads of every size, held, and through the slow uncached path
    for (int g = 0; g < 8; g++) begin
      bit [1:0] size;
      size = 2'(g % 4);
      begin_group();
      head = add_op(`NB_OP_LOAD, gen.io_page + 64'h400 + 64'(64 * g + 8 * (g % 2) + (1 << size)),
                    size, 0, g >= 4);
      io_loads.push_back(head);
      void'(add_load(warm_line(1, 0) + 8));
      end_group();
      add_group(g % 2 ? KIND_IO_MISS : KIND_PLAIN, head, 1'b1);
      io_miss_path[$] = g % 2;
    end

    // IO store then IO load of the same bytes
    for (int g = 0; g < 2; g++) begin
      begin_group();
      first = add_store(gen.io_page + 64'h800 + 64'(64 * g), `NB_SZ_DOUBLE);
      track(first);
      head = add_load(gen.io_page + 64'h800 + 64'(64 * g), `NB_SZ_DOUBLE);
      io_loads.push_back(head);
      end_group();
      add_group(KIND_DRAIN, head, 1'b0, first, first);
    end

    // SC once more with no reservation, after every earlier one has been used up
    line = warm_line(2, 2);
    begin_group();
    sc = add_head(`NB_OP_SC, line, `NB_SZ_WORD, 8'h0, next_data());
    end_group();
    add_group(KIND_PLAIN, sc, 1'b1);
    sc_expect[sc] = 1;
  endfunction

  // Every AMO function at both sizes, with edge values in memory and in the operand
  function void build_amos();
    bit [63:0] words[4][2];
    bit [63:0] doubles[5][2];
    bit [63:0] line;
    bit [63:0] vaddr;
    int        head;
    int        n;

    words = '{'{64'h8000_0000, 64'hFFFF_FFFF},
              '{64'hFFFF_FFFF, 64'h0000_0001},
              '{64'h7FFF_FFFF, 64'h8000_0000},
              '{64'h0000_0000, 64'hFFFF_FFFE}};
    doubles = '{'{64'h8000_0000_0000_0000, 64'hFFFF_FFFF_FFFF_FFFF},
                '{64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_0001},
                '{64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000},
                '{64'h0000_0000_8000_0000, 64'hFFFF_FFFF_0000_0000},
                '{64'h0000_0000_0000_0000, 64'hFFFF_FFFF_FFFF_FFFE}};
    n = 0;
    for (int func = `NB_AMO_SWAP; func <= `NB_AMO_MAXU; func++)
      for (int size = 0; size < 2; size++) begin
        begin_group();
        head = -1;
        for (int v = 0; v < (size ? 5 : 4); v++) begin
          line = fresh_line(n % 3, n % 2);
          if (n % 4 != 3) warm_va(line);
          vaddr = line + 64'(8 * (v % 8)) + ((size == 0 && v % 2) ? 64'd4 : 64'd0);
          n++;
          if (size) begin
            preset(vaddr, doubles[v][0], 8);
            void'(add_head(`NB_OP_AMO, vaddr, `NB_SZ_DOUBLE, 8'(func), doubles[v][1], v[0],
                           v[1]));
          end else begin
            preset(vaddr, words[v][0], 4);
            void'(add_head(`NB_OP_AMO, vaddr, `NB_SZ_WORD, 8'(func),
                           {$urandom(), words[v][1][31:0]}, v[0], v[1]));
          end
          if (head < 0) head = program_ops.size() - 1;
          void'(add_op(`NB_OP_LOAD, vaddr, size ? `NB_SZ_DOUBLE : `NB_SZ_WORD, 0, 1'b1));
        end
        end_group();
        add_group(KIND_PLAIN, head, 1'b1);
      end

    // Three AMOs on one doubleword, each seeing the one before
    line = warm_line(0, 2);
    preset(line, 64'hFFFF_FFFF_FFFF_FFFF, 8);
    begin_group();
    head = add_head(`NB_OP_AMO, line, `NB_SZ_DOUBLE, {4'h0, `NB_AMO_ADD}, 64'h1);
    void'(add_head(`NB_OP_AMO, line, `NB_SZ_DOUBLE, {4'h0, `NB_AMO_MIN}, 64'h8000_0000_0000_0000));
    void'(add_head(`NB_OP_AMO, line + 4, `NB_SZ_WORD, {4'h0, `NB_AMO_MAXU}, 64'h1234_5678));
    void'(add_load(line));
    end_group();
    add_group(KIND_PLAIN, head, 1'b1);
  endfunction

  // --------------------------------------------------------------------------
  // Groups
  // --------------------------------------------------------------------------
  virtual function void start_group(int index);
    armed = 1'b0;
    cfg.l1_uncached_miss_pct = io_miss_path[index] ? 100 : 0;
    if (held[index]) hold_head(head_of[index]);
    for (int i = group_first[index]; i <= group_last[index]; i++)
      if (!(kind[index] inside {KIND_INVALIDATE, KIND_LATE_SC} && i == other_of[index]))
        release_op(i, cycle + 2);
  endfunction

  virtual function void group_cycle(int index, longint t);
    int        lr;
    int        amo;
    bit [`NB_PA_W-1:0] paddr;

    if (armed) return;
    lr = head_of[index];

    // The SC goes once the lock timeout must have passed
    if (kind[index] == KIND_LATE_SC) begin
      if (!answer_at.exists(lr)) return;
      armed = 1'b1;
      release_op(other_of[index], answer_at[lr] + SC_EXPIRED + 10);
      return;
    end

    // Once the LR, or the AMO that moved the lock away, has its value, invalidate and then
    // send the SC
    if (kind[index] == KIND_INVALIDATE) begin
      amo = (program_ops[lr + 1].kind == `NB_OP_AMO) ? lr + 1 : -1;
      if (!late_at.exists(amo < 0 ? lr : amo) || remote_pending) return;
      armed = 1'b1;
      if (inv_mode[index] == 2) begin
        release_op(other_of[index], cycle + 1);
        return;
      end
      paddr          = golden.paddr_of(inv_line[index]);

      // The L1D holds an invalidation of the locked line until the SC's unlock
      if (l1d.holds_lock(paddr[`NB_PA_W-1:6])) begin
        if (amo >= 0) nb_tb_fail("testbench: the reserved line is still locked after the AMO");
        l1d.external_invalidate(paddr[`NB_PA_W-1:6]);
        release_op(other_of[index], cycle + 4);
        return;
      end
      remote_paddr   = paddr;
      remote_bytes   = 0;
      remote_pending = 1'b1;
      release_op(other_of[index], cycle + 4);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // First sign of the head op at the ports
  function longint first_action(int head);
    nb_tb_op op;
    op = program_ops[head];
    if (op.is_fence()) return committed_at.exists(head) ? committed_at[head] : -1;
    if (op.kind == `NB_OP_SC) return late_at.exists(head) ? late_at[head] : -1;
    return read_at.exists(head) ? read_at[head] : -1;
  endfunction

  virtual task final_check();
    longint drained;
    longint action;
    longint young_first;
    int     fence_waits;
    int     barriers;
    int     slow_drains;
    int     inv_done;

    super.final_check();
    foreach (kind[g]) begin
      case (kind[g])
        KIND_FENCE, KIND_DRAIN: begin
          drained = latest_performed(first_old[g], last_old[g]);
          action  = first_action(head_of[g]);
          if (action < 0) nb_tb_fail($sformatf("%s never acted", program_ops[head_of[g]].describe()));
          else if (action <= drained)
            nb_tb_fail($sformatf("%s acted in cycle %0d, older stores drained in cycle %0d",
                                 program_ops[head_of[g]].describe(), action, drained));
          else fence_waits++;
        end
        KIND_BARRIER: begin
          drained     = latest_performed(first_old[g], last_old[g]);
          young_first = -1;
          foreach (young_group[s]) begin
            if (young_group[s] != g || !performed_at.exists(s)) continue;
            if (young_first < 0 || performed_at[s] < young_first) young_first = performed_at[s];
          end
          if (young_first >= 0 && young_first <= drained)
            nb_tb_fail($sformatf("a store younger than %s was performed in cycle %0d, the older one in %0d",
                                 program_ops[head_of[g]].describe(), young_first, drained));
          if (committed_at.exists(head_of[g]) && committed_at.exists(first_old[g]) &&
              drained - committed_at[first_old[g]] > SLOW_DRAIN) begin
            slow_drains++;
            if (committed_at[head_of[g]] >= drained)
              nb_tb_fail($sformatf("%s committed in cycle %0d, after the older store drained in %0d",
                                   program_ops[head_of[g]].describe(), committed_at[head_of[g]],
                                   drained));
          end
          barriers++;
        end
        KIND_LATE_SC: check_unlock_after(head_of[g]);
        KIND_INVALIDATE: if (inv_mode[g] != 2) inv_done++;
        default: ;
      endcase
    end

    // Each IO load reaches the device once and is never replayed
    foreach (io_loads[i]) begin
      int                  index;
      bit [`NB_LINE_W-1:0] line;
      index = io_loads[i];
      line  = line_of(program_ops[index].vaddr());
      if (!device_reads.exists(index) || device_reads[index] != 1)
        nb_tb_fail($sformatf("%s reached the device %0d times", program_ops[index].describe(),
                             device_reads.exists(index) ? device_reads[index] : 0));
      if (replay_reads.exists(line))
        nb_tb_fail($sformatf("%s was replayed", program_ops[index].describe()));
    end

    $display("head ops: %0d held at the head, %0d waited for the drain, %0d barriers, %0d invalidations",
             holds_checked, fence_waits, barriers, inv_done);
    $display("head ops: %0d line writes refused, %0d SC results checked, %0d slow drains under FENCE.TSO",
             misses, sc_expect.num(), slow_drains);
    if (reservation) begin
      if (inv_done == 0) nb_tb_fail("no reserved line was invalidated");
      if (l1d.deferrals == 0) nb_tb_fail("no invalidation of a reserved line was held by its lock");
    end else begin
      if (holds_checked < 20) nb_tb_fail($sformatf("only %0d head ops held", holds_checked));
      if (misses == 0) nb_tb_fail("no older store missed, the drain was never waited for");
      if (slow_drains == 0) nb_tb_fail("no FENCE.TSO had an older store that drained slowly");
    end
  endtask

endclass

// ----------------------------------------------------------------------------
// DTLB, canonical and alignment faults and the oldest-fault register
// ----------------------------------------------------------------------------
class nb_tb_head_faults extends nb_tb_head_base;

  localparam int SINGLE  = 0;
  localparam int OLDER   = 1;
  localparam int YOUNGER = 2;
  localparam int FLUSH   = 3;
  localparam int BEHIND  = 4;
  localparam int BOTH    = 5;

  localparam int GUARD_RELEASE = 40;

  bit        io_atomics;
  int        scenario[$];
  int        guard_of[$];
  int        a_of[$];
  int        b_of[$];
  int        checked_windows;
  int        clears_seen;
  bit        flushed;
  bit [63:0] top_low;

  function new(virtual nb_lsu_if vif, bit io_atomics);
    super.new(vif);
    this.io_atomics = io_atomics;
    check_reads     = 1'b1;
    fault_hits      = 1'b1;
  endfunction

  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.l1_warm_pct = 0;
    return 1'b1;
  endfunction

  function bit [63:0] good_line(int r, int p);
    bit [63:0] line;
    line = fresh_line(r, p);
    warm_writable(line);
    return line;
  endfunction

  function void add_case(int kind, int guard, int a, int b = -1);
    scenario.push_back(kind);
    guard_of.push_back(guard);
    a_of.push_back(a);
    b_of.push_back(b);
  endfunction

  function int add_faulting(bit [2:0] kind, bit [63:0] vaddr, bit [1:0] size,
                            bit [7:0] func = 8'h0);
    int index;
    index = add_head(kind, vaddr, size, func, next_data());
    if (!program_ops[index].fault)
      $fatal(1, "testbench: %s does not fault", program_ops[index].describe());
    return index;
  endfunction

  // Each case alone, behind a held good load so that it waits in the window
  function void single(bit [2:0] kind, bit [63:0] vaddr, bit [1:0] size, bit [7:0] func = 8'h0);
    int guard;
    begin_group();
    guard = add_load(good_line(0, 0) + 8);
    add_case(SINGLE, guard, add_faulting(kind, vaddr, size, func));
    end_group();
  endfunction

  virtual function void build_program();
    bit [63:0] page_fault;
    bit [63:0] access_fault;
    bit [63:0] good;
    bit [63:0] vaddr;
    int        a;
    int        b;
    int        guard;

    // A good page after each faulting page, and the last canonical page of the low half
    page_fault   = gen.fault_region[0] + 64'h1000;
    access_fault = gen.fault_region[1] + 64'h1000;
    for (int i = 0; i < 2; i++) begin
      gen.pagemap.map(gen.fault_region[i][63:12] + 2, gen.fresh_ppn(), 1'b0, `NB_TLB_OK);
      tlb.present[gen.fault_region[i][63:12] + 2] = 1'b1;
      warm_writable(gen.fault_region[i] + 64'h2000);
      warm_writable(gen.fault_region[i] + 64'h0FC0);
    end
    top_low = 64'h0000_7FFF_FFFF_F000;
    gen.pagemap.map(top_low[63:12], gen.fresh_ppn(), 1'b0, `NB_TLB_OK);
    tlb.present[top_low[63:12]] = 1'b1;
    warm_writable(top_low + 64'hFC0);

    if (io_atomics) begin
      for (int s = 0; s < 2; s++) begin
        bit [1:0] size;
        size  = s ? `NB_SZ_DOUBLE : `NB_SZ_WORD;
        vaddr = gen.io_page + 64'(128 * s);
        begin_group();
        guard = add_load(good_line(0, 0) + 8);
        a = add_head(`NB_OP_LR, vaddr, size);
        expect_op_fault(a, `NB_CAUSE_LD_ACCESS);
        add_case(SINGLE, guard, a);
        end_group();
        begin_group();
        guard = add_load(good_line(0, 0) + 8);
        a = add_head(`NB_OP_SC, vaddr + 16, size, 8'h0, next_data());
        expect_op_fault(a, `NB_CAUSE_ST_ACCESS);
        add_case(SINGLE, guard, a);
        end_group();
        for (int f = `NB_AMO_SWAP; f <= `NB_AMO_MAXU; f += 4) begin
          begin_group();
          guard = add_load(good_line(0, 0) + 8);
          a = add_head(`NB_OP_AMO, vaddr + 32, size, 8'(f), next_data());
          expect_op_fault(a, `NB_CAUSE_ST_ACCESS);
          add_case(SINGLE, guard, a);
          end_group();
        end
        // An LR and its SC together, the LR the older fault
        begin_group();
        guard = add_load(good_line(0, 0) + 8);
        a = add_head(`NB_OP_LR, vaddr + 8, size);
        expect_op_fault(a, `NB_CAUSE_LD_ACCESS);
        b = add_head(`NB_OP_SC, vaddr + 8, size, 8'h0, next_data());
        expect_op_fault(b, `NB_CAUSE_ST_ACCESS);
        add_case(OLDER, guard, a, b);
        end_group();
      end
      return;
    end

    // DTLB page and access faults on loads and stores of every size
    for (int s = 0; s < 4; s++) begin
      single(`NB_OP_LOAD, page_fault + 64'(64 * s + 8), 2'(s));
      single(`NB_OP_LOAD, access_fault + 64'(64 * s + 16), 2'(s));
      single(`NB_OP_STORE, page_fault + 64'(64 * s + 24), 2'(s));
      single(`NB_OP_STORE, access_fault + 64'(64 * s + 32), 2'(s));
    end

    // Non-canonical addresses, also where the DTLB holds a translation for them
    good = good_line(1, 0);
    vaddr = good ^ 64'h4000_0000_0000_0000;
    gen.pagemap.map(vaddr[63:12], gen.fresh_ppn(), 1'b0, `NB_TLB_OK);
    tlb.present[vaddr[63:12]] = 1'b1;
    single(`NB_OP_LOAD, vaddr + 8, `NB_SZ_DOUBLE);
    single(`NB_OP_STORE, vaddr + 16, `NB_SZ_WORD);
    single(`NB_OP_LOAD, (good ^ 64'h0001_0000_0000_0000) + 24, `NB_SZ_HALF);
    single(`NB_OP_STORE, (good ^ 64'h8000_0000_0000_0000) + 40, `NB_SZ_BYTE);

    // Misaligned LR, SC and AMO, inside a line and across one, on lines that are not resident
    single(`NB_OP_LR, fresh_line(2, 0) + 2, `NB_SZ_WORD);
    single(`NB_OP_LR, fresh_line(2, 0) + 4, `NB_SZ_DOUBLE);
    single(`NB_OP_LR, fresh_line(2, 0) + 62, `NB_SZ_WORD);
    single(`NB_OP_SC, fresh_line(2, 1) + 1, `NB_SZ_DOUBLE);
    single(`NB_OP_SC, fresh_line(2, 1) + 6, `NB_SZ_WORD);
    single(`NB_OP_AMO, fresh_line(2, 1) + 2, `NB_SZ_WORD, {4'h0, `NB_AMO_ADD});
    single(`NB_OP_AMO, fresh_line(2, 2) + 60, `NB_SZ_DOUBLE, {4'h0, `NB_AMO_SWAP});
    single(`NB_OP_AMO, fresh_line(2, 2) + 12, `NB_SZ_DOUBLE, {4'h0, `NB_AMO_MAXU});

    // Line and page crossings with the fault in either half
    single(`NB_OP_LOAD, page_fault + 64'h7C, `NB_SZ_DOUBLE);
    single(`NB_OP_STORE, access_fault + 64'hBE, `NB_SZ_WORD);
    single(`NB_OP_LOAD, page_fault - 64'd4, `NB_SZ_DOUBLE);
    single(`NB_OP_LOAD, access_fault - 64'd1, `NB_SZ_HALF);
    single(`NB_OP_STORE, page_fault - 64'd2, `NB_SZ_WORD);
    single(`NB_OP_STORE, access_fault - 64'd6, `NB_SZ_DOUBLE);
    single(`NB_OP_LOAD, page_fault + 64'hFFC, `NB_SZ_DOUBLE);
    single(`NB_OP_STORE, access_fault + 64'hFFE, `NB_SZ_WORD);
    single(`NB_OP_LOAD, top_low + 64'hFFC, `NB_SZ_DOUBLE);
    single(`NB_OP_STORE, top_low + 64'hFFA, `NB_SZ_DOUBLE);

    // Two faults: the older first, the younger first, and flushes of either
    for (int g = 0; g < 4; g++) begin
      begin_group();
      guard = add_load(good_line(0, 1) + 8);
      a = add_faulting(`NB_OP_LOAD, page_fault + 64'(64 * g), `NB_SZ_DOUBLE);
      b = add_faulting(g % 2 ? `NB_OP_STORE : `NB_OP_LOAD, access_fault + 64'(64 * g + 8),
                       `NB_SZ_WORD);
      end_group();
      add_case(g < 2 ? OLDER : YOUNGER, guard, a, b);
    end
    for (int g = 0; g < 4; g++) begin
      begin_group();
      guard = add_load(good_line(0, 2) + 8);
      a = add_faulting(g % 2 ? `NB_OP_STORE : `NB_OP_LOAD, page_fault + 64'(64 * g + 16),
                       `NB_SZ_DOUBLE);
      b = add_load(good_line(1, 1) + 16);
      end_group();
      add_case(FLUSH, guard, a, b);
    end
    for (int g = 0; g < 3; g++) begin
      begin_group();
      guard = add_load(good_line(1, 2) + 8);
      a = add_faulting(`NB_OP_LOAD, access_fault + 64'(64 * g + 24), `NB_SZ_WORD);
      b = add_load(good_line(1, 2) + 16);
      end_group();
      add_case(BEHIND, guard, a, b);
    end
    for (int g = 0; g < 3; g++) begin
      begin_group();
      guard = add_load(good_line(0, 0) + 24);
      a = add_faulting(`NB_OP_STORE, access_fault + 64'(64 * g + 40), `NB_SZ_DOUBLE);
      b = add_faulting(`NB_OP_LOAD, page_fault + 64'(64 * g + 40), `NB_SZ_DOUBLE);
      end_group();
      add_case(BOTH, guard, a, b);
    end
  endfunction

  // Translations only the good pages give, IO pages left out
  virtual task setup();
    foreach (gen.pagemap.pages[v])
      if (gen.pagemap.pages[v].fault == `NB_TLB_OK && !gen.pagemap.pages[v].io)
        good_ppn[gen.pagemap.pages[v].ppn] = 1'b1;
  endtask

  virtual function void start_group(int index);
    flushed      = 1'b0;
    case (scenario[index])
      YOUNGER: begin
        release_op(b_of[index], cycle + 2);
        release_op(a_of[index], cycle + 2 + 2 * RECORD_DELAY);
      end
      OLDER: begin
        release_op(a_of[index], cycle + 2);
        if (b_of[index] >= 0) release_op(b_of[index], cycle + 2 + RECORD_DELAY);
      end
      default:
        for (int i = group_first[index] + 1; i <= group_last[index]; i++)
          release_op(i, cycle + 2);
    endcase
    release_op(guard_of[index], cycle + GUARD_RELEASE + (scenario[index] >= FLUSH ? 20 : 0));
    if (scenario[index] == FLUSH) request_flush(a_of[index], cycle + 2 + 2 * RECORD_DELAY);
    if (scenario[index] inside {BEHIND, BOTH})
      request_flush(b_of[index], cycle + 2 + 2 * RECORD_DELAY);
  endfunction

  virtual function void flush_sent(nb_tb_inst target);
    flushed = 1'b1;
  endfunction

  function void expect_register(int index, string when);
    nb_tb_inst inst;
    inst = live(index);
    checked_windows++;
    if (inst == null) begin
      nb_tb_fail($sformatf("testbench: %s left the window %s", program_ops[index].describe(), when));
      return;
    end
    if (!vif.m_fault_valid || vif.m_fault_tag != inst.tag)
      nb_tb_fail($sformatf("oldest-fault register %s tag %h %s, expected %s tag %h",
                           vif.m_fault_valid ? "holds" : "empty", vif.m_fault_tag, when,
                           program_ops[index].describe(), inst.tag));
  endfunction

  // Register content at fixed points of each case, before the guard load lets them commit
  virtual function void group_cycle(int index, longint t);
    int a;
    int b;
    a = a_of[index];
    b = b_of[index];
    if (t >= GUARD_RELEASE) return;
    case (scenario[index])
      SINGLE: if (t >= 2 + RECORD_DELAY) expect_register(a, "after the fault");
      OLDER:  if (t >= 2 + RECORD_DELAY) expect_register(a, "with the older fault recorded first");
      YOUNGER: begin
        if (t >= 2 + RECORD_DELAY && t < 2 + 2 * RECORD_DELAY)
          expect_register(b, "before the older op ran");
        if (t >= 2 + 3 * RECORD_DELAY) expect_register(a, "after the older op faulted");
      end
      FLUSH: begin
        if (!flushed && t >= 2 + RECORD_DELAY) expect_register(a, "before its flush");
        if (flushed && cycle == flush_sent_at + 1) begin
          clears_seen++;
          if (vif.m_fault_valid)
            nb_tb_fail($sformatf("oldest-fault register holds tag %h in the cycle after the flush of its op",
                                 vif.m_fault_tag));
        end
      end
      default: begin
        if (t >= 2 + RECORD_DELAY) expect_register(a, flushed ? "after a younger flush" :
                                                          "before a younger flush");
      end
    endcase
  endfunction

  virtual task final_check();
    super.final_check();
    $display("faults: %0d register checks, %0d fixed-point checks, %0d flushes cleared, %0d traps",
             fault_checks, checked_windows, clears_seen, rob.traps);
    if (rob.traps < scenario.size())
      nb_tb_fail($sformatf("only %0d traps for %0d cases", rob.traps, scenario.size()));
    if (!io_atomics && clears_seen < 4)
      nb_tb_fail($sformatf("only %0d flushes of a faulting op checked", clears_seen));
    if (l1d.fills != 0) nb_tb_fail($sformatf("%0d L1D fills where nothing should miss", l1d.fills));
  endtask

endclass

// ----------------------------------------------------------------------------
// Flushes of younger ops in every cycle of an LR, an AMO and an IO load
// ----------------------------------------------------------------------------
class nb_tb_head_flush extends nb_tb_head_base;

  localparam int SWEEP    = 26;
  localparam int START    = 10;
  localparam int KIND_LR  = 0;
  localparam int KIND_AMO = 1;
  localparam int KIND_IO  = 2;

  int     kind[$];
  int     offset[$];
  int     head_of[$];
  int     young_of[$];
  int     io_of[$];
  longint sent[$];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function void build_program();
    bit [63:0] line;
    bit [63:0] io;
    int        head;
    int        young;

    for (int k = KIND_LR; k <= KIND_IO; k++)
      for (int d = 0; d <= SWEEP; d++) begin
        line = fresh_line(k, d % 3);
        warm_writable(line);
        warm_writable(line + 64);
        io   = gen.io_page + 64'(64 * (d % 32) + 16 * k);
        begin_group();
        case (k)
          KIND_LR:  head = add_head(`NB_OP_LR, line + 8, d % 2 ? `NB_SZ_WORD : `NB_SZ_DOUBLE);
          KIND_AMO: head = add_head(`NB_OP_AMO, line + 8, d % 2 ? `NB_SZ_WORD : `NB_SZ_DOUBLE,
                                    8'(d % 9), next_data(), d[0], d[1]);
          default:  head = add_load(io, `NB_SZ_DOUBLE);
        endcase
        young = add_load(line + 64 + 24);
        void'(add_load(line + 64 + 8));
        track(add_store(line + 32));
        void'(add_load(line + 8, `NB_SZ_WORD));
        if (k == KIND_LR)
          expect_sc_in_time(add_head(`NB_OP_SC, line + 8, program_ops[head].size, 8'h0,
                                     next_data()), head);
        if (k == KIND_IO) io_of.push_back(add_load(io + 8, `NB_SZ_DOUBLE));
        void'(add_store(line + 64 + 16));
        end_group();
        kind.push_back(k);
        offset.push_back(d);
        head_of.push_back(head);
        young_of.push_back(young);
        sent.push_back(-1);
        if (k == KIND_IO) io_of.push_back(head);
      end
  endfunction

  virtual function void start_group(int index);
    release_op(head_of[index], cycle + START);
    for (int i = young_of[index] + 1; i <= group_last[index]; i++) release_op(i, cycle + START + 1);
    release_op(young_of[index], cycle + START + 2 + offset[index]);
    request_flush(young_of[index], cycle + START + offset[index]);
  endfunction

  virtual function void flush_sent(nb_tb_inst target);
    if (group >= 0 && target.op.index == young_of[group]) sent[group] = cycle;
  endfunction

  virtual task final_check();
    string names[3];
    int    span[3];
    bit    hit[int];
    int    head;

    super.final_check();
    names = '{"LR", "AMO", "IO load"};
    foreach (kind[g]) begin
      head = head_of[g];
      if (!committed_at.exists(head) || !issued_at.exists(head)) continue;

      // The span of an op that ran with no flush before its commit
      if ((sent[g] < 0 || sent[g] > committed_at[head]) &&
          committed_at[head] - issued_at[head] > span[kind[g]])
        span[kind[g]] = committed_at[head] - issued_at[head];
      if (sent[g] >= 0) hit[1000 * kind[g] + int'(sent[g] - issued_at[head])] = 1'b1;
    end
    foreach (names[k]) begin
      int missing;
      missing = 0;
      for (int d = 0; d <= span[k]; d++) if (!hit.exists(1000 * k + d)) missing++;
      $display("flush sweep: %s spans %0d cycles from issue to commit, %0d of them flushed",
               names[k], span[k] + 1, span[k] + 1 - missing);
      if (span[k] == 0) nb_tb_fail($sformatf("no %s completed", names[k]));
      if (missing > 0)
        nb_tb_fail($sformatf("%0d cycles of the %s were never flushed", missing, names[k]));
    end

    foreach (io_of[i])
      if (!device_reads.exists(io_of[i]) || device_reads[io_of[i]] != 1)
        nb_tb_fail($sformatf("%s reached the device %0d times", program_ops[io_of[i]].describe(),
                             device_reads.exists(io_of[i]) ? device_reads[io_of[i]] : 0));
  endtask

endclass

// ----------------------------------------------------------------------------
// Registers through the APB port around live traffic
// ----------------------------------------------------------------------------
class nb_tb_head_regs extends nb_tb_head_base;

  localparam int STREAM     = 40;
  localparam int SWITCH_AT  = 14;
  localparam int MODE_BOUND = 2000;
  localparam int SLACK      = 5;

  localparam bit [11:0] UNMAPPED[7] = '{12'h018, 12'h01C, 12'h0FC, 12'h150, 12'hFFC, 12'h002,
                                        12'h105};

  int     stream_first[2];
  int     mode_group[2];
  int     stream_group[2];
  longint filter_setup[2];
  longint filter_done[2];
  longint mode_setup[$];
  bit [31:0] mode_value[$];
  int     mode_round[$];
  int     mode_held[2];
  bit     mode_old[2];
  longint mode_written[2];
  bit     pending_window;
  int     pending_last;
  longint pending_from;
  int     pending_checked;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function void build_program();
    bit [63:0] line;
    for (int p = 0; p < 3; p++)
      for (int l = 0; l < 64; l++) warm_writable(page_va(1, p) + 64'(64 * l));

    // Warm-up traffic for the counters
    begin_group();
    for (int i = 0; i < 24; i++) void'(add_load(page_va(1, i % 3) + 64'(64 * i + 8)));
    for (int i = 0; i < 8; i++) void'(add_store(page_va(1, i % 3) + 64'(64 * i + 32)));
    end_group();

    // Load streams, one line each, the filter switched in the middle
    for (int s = 0; s < 2; s++) begin
      stream_group[s] = group_first.size();
      begin_group();
      stream_first[s] = program_ops.size();
      for (int i = 0; i < STREAM; i++)
        void'(add_load(page_va(1, i % 3) + 64'(64 * (24 + 16 * s + i / 3) + 8 * s)));
      end_group();
    end

    // Stores that miss and a held load, while the mode changes and back
    for (int m = 0; m < 2; m++) begin
      mode_group[m] = group_first.size();
      begin_group();
      line = fresh_line(0, m);
      track(add_store(line + 8));
      track(add_store(fresh_line(2, m) + 16));
      mode_held[m] = add_load(page_va(1, 2) + 64'(64 * (60 + m)));
      void'(add_load(page_va(1, 2) + 64'(64 * (62 + m))));
      end_group();
    end

    begin_group();
    for (int i = 0; i < 8; i++) void'(add_load(page_va(1, 0) + 64'(64 * i + 16)));
    end_group();
  endfunction

  // Every register after its own reset, then writes and the error response
  virtual task setup();
    bit [31:0] value;
    bit        error;
    bit [31:0] expected[int];

    traffic = 1'b0;
    reset_for(3);
    apb.transfer(1'b0, nb_tb_apb::REG_ID, '0, value, error, 1'b1);
    if (error || value != nb_tb_apb::ID_VALUE)
      nb_tb_fail($sformatf("ID reads %h (error %0d) in the first cycle after reset", value, error));
    expected[nb_tb_apb::REG_MODE]       = 32'h0;
    expected[nb_tb_apb::REG_FILTER]     = 32'h0;
    expected[nb_tb_apb::REG_PRED_CTRL]  = 32'h1;
    expected[nb_tb_apb::REG_PRED_CLEAR] = 32'h0001_0000;
    expected[nb_tb_apb::REG_CNT_CTRL]   = 32'h0;
    for (int i = 0; i < `NB_NUM_CNT; i++) expected[nb_tb_apb::REG_CNT_BASE + 4 * i] = 32'h0;
    foreach (expected[address]) begin
      apb.transfer(1'b0, 12'(address), '0, value, error);
      if (error || value != expected[address])
        nb_tb_fail($sformatf("register %h reads %h (error %0d) after reset, expected %h", address,
                             value, error, expected[address]));
    end

    // Read-write fields, unlisted bits and read-only registers
    write_read(nb_tb_apb::REG_FILTER, 32'hFFFF_FFFF, 32'h7);
    write_read(nb_tb_apb::REG_FILTER, 32'h0000_0001, 32'h1);
    write_read(nb_tb_apb::REG_FILTER, 32'h0000_0002, 32'h2);
    write_read(nb_tb_apb::REG_FILTER, 32'hFFFF_FFF8, 32'h0);
    write_read(nb_tb_apb::REG_FILTER, 32'h0000_0004, 32'h4);
    write_read(nb_tb_apb::REG_FILTER, 32'h0000_0000, 32'h0);
    write_read(nb_tb_apb::REG_PRED_CTRL, 32'hFFFF_FFFE, 32'h0);
    write_read(nb_tb_apb::REG_PRED_CTRL, 32'h0000_0001, 32'h1);
    write_read(nb_tb_apb::REG_PRED_CLEAR, 32'h0000_1234, 32'h0000_1234);
    write_read(nb_tb_apb::REG_PRED_CLEAR, 32'h0000_0000, 32'h0000_0000);
    write_read(nb_tb_apb::REG_PRED_CLEAR, 32'h0001_0000, 32'h0001_0000);
    write_read(nb_tb_apb::REG_MODE, 32'hFFFF_FFF8, 32'h0);
    write_read(nb_tb_apb::REG_ID, 32'h1234_5678, nb_tb_apb::ID_VALUE);
    write_read(nb_tb_apb::REG_CNT_CTRL, nb_tb_apb::CNT_CLEAR, 32'h0);
    write_read(nb_tb_apb::REG_CNT_BASE, 32'hFFFF_FFFF, 32'h0);
    write_read(nb_tb_apb::REG_CNT_BASE + 12'h040, 32'h0000_0005, 32'h0);
    foreach (UNMAPPED[i]) begin
      apb.transfer(1'b0, UNMAPPED[i], '0, value, error);
      if (!error) nb_tb_fail($sformatf("read of unmapped address %h gave no error", UNMAPPED[i]));
      apb.transfer(1'b1, UNMAPPED[i], 32'hFFFF_FFFF, value, error);
      if (!error) nb_tb_fail($sformatf("write to unmapped address %h gave no error", UNMAPPED[i]));
    end

    // An idle mode change takes effect at once
    apb.write(nb_tb_apb::REG_MODE, 32'h1);
    repeat (4) @(posedge vif.clk);
    apb.read(nb_tb_apb::REG_MODE, value);
    if (value != 32'h3) nb_tb_fail($sformatf("MODE reads %h after an idle change to TSO", value));
    apb.write(nb_tb_apb::REG_MODE, 32'h0);
    repeat (4) @(posedge vif.clk);
    apb.read(nb_tb_apb::REG_MODE, value);
    if (value != 32'h0) nb_tb_fail($sformatf("MODE reads %h after an idle change to RVWMO", value));

    configure(1'b0);
    apb.write(nb_tb_apb::REG_CNT_CTRL, nb_tb_apb::CNT_CLEAR);
    rob.last_commit = cycle;
  endtask

  task write_read(bit [11:0] address, bit [31:0] data, bit [31:0] expected);
    bit [31:0] value;
    bit        error;
    apb.transfer(1'b1, address, data, value, error);
    if (error) nb_tb_fail($sformatf("write of %h to register %h gave an error", data, address));
    apb.transfer(1'b0, address, '0, value, error);
    if (error || value != expected)
      nb_tb_fail($sformatf("register %h reads %h (error %0d) after writing %h, expected %h",
                           address, value, error, data, expected));
  endtask

  virtual function void start_group(int index);
    for (int i = group_first[index]; i <= group_last[index]; i++) begin
      if (index == stream_group[0] || index == stream_group[1])
        release_op(i, cycle + 2 + (i - group_first[index]));
      else if (i != mode_held[0] && i != mode_held[1]) release_op(i, cycle + 2);
    end
    if (index == mode_group[0] || index == mode_group[1]) cfg.l1_fill_delay_max = 60;
    else cfg.l1_fill_delay_max = 20;
  endfunction

  // Neither count may offer room while a change is pending and ops are still held
  virtual function void every_cycle();
    super.every_cycle();
    if (!pending_window || cycle < pending_from || rob.window.size() == 0 ||
        rob.window[0].op.index > pending_last)
      return;
    pending_checked++;
    if (vif.s_alloc_lq_free != 0 || vif.s_alloc_sq_free != 0)
      nb_tb_fail($sformatf("free counts LQ %0d SQ %0d while a mode change is pending",
                           vif.s_alloc_lq_free, vif.s_alloc_sq_free));
  endfunction

  task wait_group(int index);
    while (group < index && !groups_done) @(posedge vif.clk);
  endtask

  task wait_issued(int index);
    while (!issued_at.exists(index) && !groups_done) @(posedge vif.clk);
  endtask

  task counters_check();
    bit [31:0] value;
    read_counters();
    if (counter_value[`NB_CNT_LD_COMMIT] != rob.committed_loads)
      nb_tb_fail($sformatf("LD_COMMIT reads %0d, %0d loads committed", counter_value[`NB_CNT_LD_COMMIT],
                           rob.committed_loads));
    if (counter_value[`NB_CNT_LD_COMMIT] == 0) nb_tb_fail("no load counted before the clear");
    apb.write(nb_tb_apb::REG_CNT_CTRL, nb_tb_apb::CNT_CLEAR);
    rob.committed_loads = 0;
    rob.load_traps      = 0;
    for (int i = 0; i < `NB_NUM_CNT; i++) begin
      apb.read(nb_tb_apb::REG_CNT_BASE + 12'(4 * i), value);
      if (value != 0) nb_tb_fail($sformatf("counter %0d reads %0d after the clear", i, value));
    end
  endtask

  task switch_filter(int s, bit [1:0] filter);
    wait_group(stream_group[s]);
    wait_issued(stream_first[s] + SWITCH_AT);
    filter_setup[s] = cycle + 1;
    apb.write(nb_tb_apb::REG_FILTER, {30'h0, filter});
    filter_done[s] = cycle;
  endtask

  // Reads MODE until the change is in force, keeping every sample
  task change_mode(int m);
    bit [31:0] value;
    longint    written;
    wait_group(mode_group[m]);
    while (live(mode_held[m] + 1) == null && !groups_done) @(posedge vif.clk);
    repeat (3) @(posedge vif.clk);
    apb.read(nb_tb_apb::REG_MODE, value);
    mode_old[m] = value[nb_tb_apb::MODE_ACTIVE];
    apb.write(nb_tb_apb::REG_MODE, {31'h0, !mode_old[m]});
    written         = cycle;
    mode_written[m] = cycle;
    pending_from    = cycle + 1;
    pending_window  = 1'b1;
    pending_last    = group_last[mode_group[m]];
    release_op(mode_held[m], written + 12);
    forever begin
      mode_setup.push_back(cycle + 1);
      apb.read(nb_tb_apb::REG_MODE, value);
      mode_value.push_back(value);
      mode_round.push_back(m);
      if (value[nb_tb_apb::MODE_ACTIVE] != mode_old[m] && !value[nb_tb_apb::MODE_PENDING]) break;
      if (cycle - written > MODE_BOUND) begin
        nb_tb_fail($sformatf("mode change not in force %0d cycles after the write, MODE %h",
                             MODE_BOUND, value));
        break;
      end
    end
    pending_window = 1'b0;
  endtask

  virtual task body();
    fork
      flush_driver();
    join_none
    pause_groups(1);
    counters_check();
    resume_groups();
    switch_filter(0, `NB_FILTER_ALL);
    switch_filter(1, `NB_FILTER_NUS_NRS);
    change_mode(0);
    change_mode(1);
    while (!groups_done) @(posedge vif.clk);
  endtask

  // Replayed once its line was read through the replay port
  function bit replayed(int index);
    return replay_reads.exists(line_of(program_ops[index].vaddr()));
  endfunction

  virtual task final_check();
    int     loads_before;
    int     loads_after;
    longint busy;
    int     busy_samples[2];

    super.final_check();

    // Filter writes take effect at once
    for (int s = 0; s < 2; s++)
      for (int i = stream_first[s]; i < stream_first[s] + STREAM; i++) begin
        bit want;
        want = (s == 0);
        if (committed_at.exists(i) && committed_at[i] < filter_setup[s] - 1) begin
          loads_before++;
          if (replayed(i) == want)
            nb_tb_fail($sformatf("%s committed before the filter write, replayed %0d",
                                 program_ops[i].describe(), replayed(i)));
        end
        if (issued_at.exists(i) && issued_at[i] > filter_done[s] + 1) begin
          loads_after++;
          if (replayed(i) != want)
            nb_tb_fail($sformatf("%s issued after the filter write, replayed %0d",
                                 program_ops[i].describe(), replayed(i)));
        end
      end
    if (loads_before < 4 || loads_after < 4)
      nb_tb_fail($sformatf("filter switches split the streams %0d before and %0d after", loads_before,
                           loads_after));

    // The mode changes only once the queues and the store buffer are empty
    for (int m = 0; m < 2; m++) begin
      busy = -1;
      for (int i = group_first[mode_group[m]]; i <= group_last[mode_group[m]]; i++) begin
        if (committed_at.exists(i) && committed_at[i] > busy) busy = committed_at[i];
        if (performed_at.exists(i) && performed_at[i] > busy) busy = performed_at[i];
      end
      foreach (mode_setup[k]) begin
        if (mode_round[k] != m) continue;
        if (mode_setup[k] < busy) begin
          busy_samples[m]++;
          if (mode_value[k][nb_tb_apb::MODE_ACTIVE] != mode_old[m] ||
              !mode_value[k][nb_tb_apb::MODE_PENDING] ||
              mode_value[k][nb_tb_apb::MODE_REQ] == mode_old[m])
            nb_tb_fail($sformatf("MODE reads %h in cycle %0d, the LSU was busy until cycle %0d",
                                 mode_value[k], mode_setup[k], busy));
        end else if (mode_setup[k] >= busy + SLACK &&
                     (mode_value[k][nb_tb_apb::MODE_ACTIVE] == mode_old[m] ||
                      mode_value[k][nb_tb_apb::MODE_PENDING]))
          nb_tb_fail($sformatf("MODE reads %h in cycle %0d, the LSU was empty from cycle %0d",
                               mode_value[k], mode_setup[k], busy + 1));
      end
      $display("mode change %0d: written in cycle %0d, busy until %0d, %0d samples while busy", m,
               mode_written[m], busy, busy_samples[m]);
      if (busy_samples[m] < 3)
        nb_tb_fail($sformatf("only %0d MODE reads while the change was pending", busy_samples[m]));
    end
    $display("registers: %0d loads before and %0d after the filter writes, %0d pending cycles checked",
             loads_before, loads_after, pending_checked);
    if (pending_checked == 0) nb_tb_fail("no cycle with a pending change was checked");
  endtask

endclass

// ----------------------------------------------------------------------------
// Names of the tests in this file
// ----------------------------------------------------------------------------
class nb_tb_head_tests;

  static function bit owns(string test);
    return test inside {"head_ops", "head_reservation", "head_faults", "head_io_atomic",
                        "head_flush", "head_regs"};
  endfunction

  static function nb_tb_directed create(virtual nb_lsu_if vif, string test);
    case (test)
      "head_ops":         begin nb_tb_head_ops t = new(vif, 1'b0); return t; end
      "head_reservation": begin nb_tb_head_ops t = new(vif, 1'b1); return t; end
      "head_faults":      begin nb_tb_head_faults t = new(vif, 1'b0); return t; end
      "head_io_atomic":   begin nb_tb_head_faults t = new(vif, 1'b1); return t; end
      "head_flush":       begin nb_tb_head_flush t = new(vif); return t; end
      default:            begin nb_tb_head_regs t = new(vif); return t; end
    endcase
  endfunction

endclass
