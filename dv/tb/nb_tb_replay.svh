// ============================================================================
// nb_tb_replay.svh : directed replay runs, mismatches, misses and flushes
// ============================================================================

// ----------------------------------------------------------------------------
// Replay-port monitor and the stale-load group shared by the replay tests
// ----------------------------------------------------------------------------
class nb_tb_replay_base extends nb_tb_directed;

  localparam int LATE_ADDR = 7;

  // Group ops, one line each
  int        store_of[$];
  int        loads_of[$][$];
  int        owner[bit [`NB_LINE_W-1:0]];

  // Replay port, per op index
  longint    replay_req[int][$];
  int        replay_miss[int];
  longint    pending_req[$];
  int        pending_op[$];
  longint    squash_at[int];
  int        squash_order[$];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  // The predictor would learn to hold the stale loads back
  virtual task setup();
    apb.write(nb_tb_apb::REG_PRED_CTRL, 32'h0);
  endtask

  function int add_owned_load(bit [63:0] vaddr);
    int index;
    index = add_load(vaddr);
    warm_va(vaddr);
    owner[golden.paddr_of(vaddr) >> 6] = index;
    return index;
  endfunction

  // An older store whose address comes late, then loads issued ahead of it. The store
  // writes the bytes of the load given by target, or a line of its own when target < 0.
  function void stale_group(int count, int target, output int loads[$]);
    bit [63:0] vaddr[$];
    int        store;
    for (int i = 0; i < count; i++) vaddr.push_back(fresh_line(i % 3, (i / 3) % 3) + 64'(8 * (i % 8)));
    begin_group();
    store = add_store(target >= 0 ? vaddr[target] : fresh_line(2, 2));
    loads.delete();
    foreach (vaddr[i]) loads.push_back(add_owned_load(vaddr[i]));
    end_group();
    store_of.push_back(store);
    loads_of.push_back(loads);
  endfunction

  // Loads two per cycle from start, the store's data with them and its address late
  function void release_stale(int index, longint start);
    release_data(store_of[index], start);
    foreach (loads_of[index][i]) release_op(loads_of[index][i], start + i / 2);
    release_addr(store_of[index], start + LATE_ADDR);
  endfunction

  function int owner_of(bit [`NB_PA_W-1:0] paddr);
    bit [`NB_LINE_W-1:0] line;
    line = paddr[`NB_PA_W-1:6];
    return owner.exists(line) ? owner[line] : -1;
  endfunction

  virtual function void replay_seen(int index);
  endfunction

  virtual function void every_cycle();
    int index;
    if (!traffic) return;

    // Answers come two cycles after their request
    if (vif.m_l1rp_resp_valid && pending_req.size() > 0 && pending_req[0] + 2 == cycle) begin
      void'(pending_req.pop_front());
      index = pending_op.pop_front();
      if (index >= 0 && vif.m_l1rp_resp_code == `NB_RESP_MISS) begin
        if (!replay_miss.exists(index)) replay_miss[index] = 0;
        replay_miss[index]++;
      end
    end
    if (vif.m_l1rp_req_valid) begin
      index = (vif.m_l1rp_req_kind == `NB_RKIND_REPLAY) ? owner_of(vif.m_l1rp_req_addr) : -1;
      pending_req.push_back(cycle);
      pending_op.push_back(index);
      if (index >= 0) begin
        replay_req[index].push_back(cycle);
        replay_seen(index);
      end
    end
  endfunction

  virtual function void squash_seen(nb_tb_inst inst);
    squash_at[inst.op.index] = cycle;
    squash_order.push_back(inst.op.index);
  endfunction

  // Requests for an op in the cycles from..to
  function int requests_between(int index, longint from, longint to);
    int count;
    count = 0;
    if (!replay_req.exists(index)) return 0;
    foreach (replay_req[index][i])
      if (replay_req[index][i] >= from && replay_req[index][i] <= to) count++;
    return count;
  endfunction

  function longint last_request_before(int index, longint limit);
    longint found;
    found = -1;
    if (!replay_req.exists(index)) return -1;
    foreach (replay_req[index][i]) if (replay_req[index][i] <= limit) found = replay_req[index][i];
    return found;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Back-to-back mismatches: the load fetched again after a squash reads stale data too
// ----------------------------------------------------------------------------
class nb_tb_replay_b2b extends nb_tb_replay_base;

  localparam int GROUPS = 16;

  int  first_load[$];
  int  second_store[$];
  int  second_load[$];
  int  pairs;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  // Store, its stale load, a younger store and its stale load
  virtual function void build_program();
    bit [63:0] first;
    bit [63:0] second;
    for (int g = 0; g < GROUPS; g++) begin
      first  = fresh_line(g % 3, 0) + 64'(8 * (g % 8));
      second = (g % 2) ? first + 64'h20 : fresh_line(g % 3, 1) + 64'(8 * ((g + 5) % 8));
      begin_group();
      store_of.push_back(add_store(first));
      first_load.push_back(add_owned_load(first));
      second_store.push_back(add_store(second));
      second_load.push_back(add_owned_load(second));
      void'(add_owned_load(fresh_line(g % 3, 2) + 8));
      end_group();
    end
  endfunction

  virtual function void start_group(int index);
    release_data(store_of[index], cycle + 2);
    release_op(first_load[index], cycle + 2);
    release_data(second_store[index], cycle + 2);
    release_op(second_load[index], cycle + 2);
    release_op(second_load[index] + 1, cycle + 3);
    release_addr(store_of[index], cycle + 2 + LATE_ADDR);
  endfunction

  // The younger store's address stays unknown until the first squash has been acted on
  virtual function void squash_seen(nb_tb_inst inst);
    super.squash_seen(inst);
    if (group < 0 || inst.op.index != first_load[group]) return;
    release_addr(second_store[group], cycle + 12 + group % 5);
  endfunction

  virtual task final_check();
    int previous;
    foreach (first_load[g]) begin
      if (!squash_at.exists(first_load[g]) || !squash_at.exists(second_load[g])) begin
        nb_tb_fail($sformatf("group %0d: squashes of op %0d %s and op %0d %s", g, first_load[g],
                             nb_tb_pick(squash_at.exists(first_load[g]), "seen", "missing"),
                             second_load[g],
                             nb_tb_pick(squash_at.exists(second_load[g]), "seen", "missing")));
        continue;
      end
      previous = -1;
      foreach (squash_order[i]) if (squash_order[i] == second_load[g] && i > 0) previous = squash_order[i-1];
      if (previous != first_load[g])
        nb_tb_fail($sformatf("group %0d: the squash of op %0d does not follow that of op %0d", g,
                             second_load[g], first_load[g]));
      else pairs++;
      $display("replay b2b: group %0d squashes in cycles %0d and %0d", g, squash_at[first_load[g]],
               squash_at[second_load[g]]);
    end
    $display("replay b2b: %0d of %0d groups with back-to-back mismatches, %0d squashes", pairs,
             GROUPS, rob.squashes);
  endtask

endclass

// ----------------------------------------------------------------------------
// Mismatch of the first load of a replay run, with younger replay reads in flight
// ----------------------------------------------------------------------------
class nb_tb_replay_younger extends nb_tb_replay_base;

  localparam int GROUPS = 16;
  localparam int LOADS  = 6;

  int in_flight[$];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  virtual function void build_program();
    int loads[$];
    for (int g = 0; g < GROUPS; g++) stale_group(LOADS, 0, loads);
  endfunction

  virtual function void start_group(int index);
    release_stale(index, cycle + 2);
  endfunction

  // Reads of younger loads sent between the squashed load's read and its squash
  virtual task final_check();
    int     squashed;
    longint read_at;
    int     younger;
    int     total;
    total = 0;
    foreach (loads_of[g]) begin
      squashed = loads_of[g][0];
      if (!squash_at.exists(squashed)) begin
        nb_tb_fail($sformatf("group %0d: op %0d was never squashed", g, squashed));
        continue;
      end
      read_at = last_request_before(squashed, squash_at[squashed]);
      younger = 0;
      for (int i = 1; i < LOADS; i++)
        younger += requests_between(loads_of[g][i], read_at, squash_at[squashed]);
      in_flight.push_back(younger);
      if (younger > 0) total++;
      $display("replay younger: group %0d read in cycle %0d, squash in cycle %0d, %0d younger reads in flight",
               g, read_at, squash_at[squashed], younger);
    end
    $display("replay younger: %0d of %0d squashes had younger replay reads in flight", total,
             GROUPS);
    if (total == 0) nb_tb_fail("replay younger: no squash had a younger replay read in flight");
  endtask

endclass

// ----------------------------------------------------------------------------
// A replay read that misses in the middle of a run, with and without a later mismatch
// ----------------------------------------------------------------------------
class nb_tb_replay_miss extends nb_tb_replay_base;

  localparam int GROUPS  = 16;
  localparam int LOADS   = 6;
  localparam int EVICTED = 2;
  localparam int STALE   = 4;

  bit armed;
  int missed;
  int squashed_after;

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  // Odd groups also carry a stale load behind the one that misses
  virtual function void build_program();
    int loads[$];
    for (int g = 0; g < GROUPS; g++) stale_group(LOADS, (g % 2) ? STALE : -1, loads);
  endfunction

  virtual function void start_group(int index);
    armed = 1'b0;
    release_stale(index, cycle + 2);
  endfunction

  // The line leaves the L1D unchanged once the load has read it early, so only the replay
  // read misses
  virtual function void group_cycle(int index, longint t);
    bit [`NB_PA_W-1:0] paddr;
    int                load;
    if (armed) return;
    load = loads_of[index][EVICTED];
    if (!committed_at.exists(store_of[index]) && !issued_at.exists(store_of[index])) return;
    armed        = 1'b1;
    paddr        = golden.paddr_of(program_ops[load].vaddr());
    remote_paddr = {paddr[`NB_PA_W-1:3], 3'b000};
    remote_bytes = 8;
    for (int i = 0; i < 8; i++) remote_data[8*i+:8] = l1d.mem.read(remote_paddr + i);
    remote_pending = 1'b1;
  endfunction

  virtual task final_check();
    int load;
    foreach (loads_of[g]) begin
      load = loads_of[g][EVICTED];
      if (replay_miss.exists(load)) missed++;
      if (g % 2 && squash_at.exists(loads_of[g][STALE])) squashed_after++;
      if (!(g % 2) && squash_at.exists(loads_of[g][STALE]))
        nb_tb_fail($sformatf("group %0d: op %0d squashed with no store to its bytes", g,
                             loads_of[g][STALE]));
    end
    $display("replay miss: %0d of %0d evicted loads missed on replay, %0d of %0d later mismatches squashed",
             missed, GROUPS, squashed_after, GROUPS / 2);
    if (missed == 0) nb_tb_fail("replay miss: no replay read missed");
    if (squashed_after != GROUPS / 2)
      nb_tb_fail($sformatf("replay miss: %0d of %0d stale loads behind a miss were squashed",
                           squashed_after, GROUPS / 2));
  endtask

endclass

// ----------------------------------------------------------------------------
// Branch flush while replay reads are in flight
// ----------------------------------------------------------------------------
class nb_tb_replay_flush extends nb_tb_replay_base;

  localparam int GROUPS = 18;
  localparam int LOADS  = 6;
  localparam int STALE  = 3;

  bit        armed;
  nb_tb_inst flush_inst;
  longint    flush_at;
  bit        branch_ahead;
  bit [7:0]  tag_of[int];
  int     trigger_of[$];
  int     flushed_at_of[$];
  int     removed_in_flight;
  int     flushes;
  nb_tb_inst previous[$];

  function new(virtual nb_lsu_if vif);
    super.new(vif);
  endfunction

  // Tag gaps stand for branches, so that a flush can remove the oldest memory op
  virtual function bit choose_knobs();
    if (!super.choose_knobs()) return 1'b0;
    cfg.gap_max = 1;
    return 1'b1;
  endfunction

  // The stale load is the flush point or just older than it, and the flush follows the read
  // of the flushed load or of an older one
  virtual function void build_program();
    int loads[$];
    for (int g = 0; g < GROUPS; g++) begin
      stale_group(LOADS, STALE, loads);
      flushed_at_of.push_back(STALE + (g / 3) % 2);
      trigger_of.push_back((g % 3 == 0) ? 1 + g % 2 : flushed_at_of[g]);
    end
  endfunction

  virtual function void start_group(int index);
    armed = 1'b0;
    release_stale(index, cycle + 2);
  endfunction

  virtual function void replay_seen(int index);
    if (group < 0 || armed || index != loads_of[group][trigger_of[group]]) return;
    flush_inst = live(loads_of[group][flushed_at_of[group]]);
    flush_at   = cycle + 1;
    armed      = 1'b1;
    if (flush_inst == null) return;
    branch_ahead = tag_of.exists(flush_inst.op.index - 1) &&
                   8'(flush_inst.tag - tag_of[flush_inst.op.index - 1]) > 1;
  endfunction

  // The flush at the load's own tag is added after the ROB model has driven the cycle, in a
  // cycle in which it neither allocates nor flushes
  task flush_driver();
    forever begin
      @(posedge vif.clk);
      #3;
      if (vif.rst || flush_inst == null || cycle < flush_at) continue;
      if (vif.s_alloc_valid != 0 || vif.s_flush_valid || rob.squash_inst != null) continue;
      if (rob.position(flush_inst.tag) >= 0 &&
          rob.window[rob.position(flush_inst.tag)] == flush_inst &&
          (rob.position(flush_inst.tag) >= 1 || (fake_head_on && vif.s_head_tag == fake_head))) begin
        rob.flush(flush_inst.tag);
        rob.branch_flushes++;
      end
      flush_inst   = null;
      fake_head_on = 1'b0;
    end
  endtask

  virtual task setup();
    super.setup();
    fork
      flush_driver();
    join_none
  endtask

  // Removed loads with a read in flight, and no result for a removed instance
  virtual function void every_cycle();
    nb_tb_inst inst;
    bit [7:0]  head;
    super.every_cycle();
    foreach (rob.window[i]) tag_of[rob.window[i].op.index] = rob.window[i].tag;

    // The branch ahead of the flushed load stays the oldest instruction until the flush
    if (flush_inst != null && branch_ahead && rob.window.size() > 0 &&
        rob.window[0] == flush_inst) begin
      fake_head    = flush_inst.tag - 8'd1;
      fake_head_on = 1'b1;
    end
    if (!traffic || group < 0 || group >= loads_of.size()) begin
      previous = rob.window;
      return;
    end
    if (vif.s_flush_valid) begin
      flushes++;
      head = vif.s_head_tag;
      foreach (loads_of[group][i]) begin
        longint read_at;
        inst = null;
        foreach (previous[s]) if (previous[s].op.index == loads_of[group][i]) inst = previous[s];
        if (inst == null) continue;
        if (nb_tb_rob::age(inst.tag, head) < nb_tb_rob::age(vif.s_flush_tag, head)) continue;
        read_at = last_request_before(loads_of[group][i], cycle);
        if (read_at >= 0 && read_at + 2 >= cycle && read_at >= inst.alloc_cycle) begin
          removed_in_flight++;
          $display("replay flush: group %0d flush in cycle %0d removes op %0d, read in cycle %0d",
                   group, cycle, loads_of[group][i], read_at);
        end
      end
    end
    if (vif.m_late_valid) begin
      inst = rob.find(vif.m_late_tag);
      if (inst != null && !inst.addr_issued && inst.op.is_load())
        nb_tb_fail($sformatf("late result for tag %h, whose instance of op %0d is not issued",
                             vif.m_late_tag, inst.op.index));
    end
    previous = rob.window;
  endfunction

  virtual task final_check();
    $display("replay flush: %0d flushes, %0d removed loads had a replay read in flight, %0d squashes",
             flushes, removed_in_flight, rob.squashes);
    if (removed_in_flight == 0)
      nb_tb_fail("replay flush: no flush removed a load with a replay read in flight");
  endtask

endclass
