// ============================================================================
// nb_tb_coherence.svh : shared memory, write invalidation and agents
// ============================================================================

// ----------------------------------------------------------------------------
// One memory image behind every hart's L1D
// ----------------------------------------------------------------------------
// A line write takes effect in the cycle the L1D answers it, and every other
// copy of the line is invalidated in that same cycle. A write to a line that
// another hart holds locked is answered miss, and its MSHR is filled only once
// the holder has unlocked the line and reported the invalidation it deferred.
class nb_tb_coherence;

  nb_tb_mem    mem;
  nb_tb_l1d    caches[int];
  nb_tb_board  board;

  int          invalidations;
  int          agent_stores;
  int          permission_waits;

  // Single-writer checks, and the lines already reported so that a lasting fault is named once
  longint      checked_cycle;
  longint      checks;
  bit          reported[bit [`NB_LINE_W-1:0]];

  function new();
    mem           = new();
    invalidations = 0;
    agent_stores  = 0;
    checked_cycle = -1;
  endfunction

  function void attach(int hart, nb_tb_l1d l1d);
    caches[hart] = l1d;
  endfunction

  function bit locked_elsewhere(int hart, bit [`NB_LINE_W-1:0] line);
    foreach (caches[h])
      if (h != hart && caches[h].locked && caches[h].locked_line == line) return 1'b1;
    return 1'b0;
  endfunction

  // Called by the L1D of the writing hart in the cycle the write is performed
  function void performed_write(int hart, bit [`NB_LINE_W-1:0] line);
    foreach (caches[h]) begin
      if (h == hart) continue;
      caches[h].remote_change(line);
      if (!caches[h].holds(line)) continue;
      if (!caches[h].can_invalidate_now(line))
        nb_tb_fail($sformatf("coherence: hart %0d cannot drop line %h in the cycle hart %0d writes it",
                             h, line, hart));
      caches[h].external_invalidate(line);
      invalidations++;
    end
  endfunction

  // Every done line write with bytes, cached or not, for the scoreboard
  function void written(int hart, bit [`NB_LINE_W-1:0] line, bit [63:0] mask, bit [511:0] data);
    if (board != null) board.performed(hart, line, mask, data);
  endfunction

  // ------------------------------------------------------------------------
  // Write permission for a line locked by another hart
  // ------------------------------------------------------------------------
  // The holder defers the invalidation until its unlock
  function void claim(int hart, bit [`NB_LINE_W-1:0] line);
    foreach (caches[h])
      if (h != hart && caches[h].holds_lock(line)) begin
        caches[h].external_invalidate(line);
        permission_waits++;
      end
  endfunction

  // ------------------------------------------------------------------------
  // One writer or several readers per line
  // ------------------------------------------------------------------------
  function bit held_elsewhere(int hart, bit [`NB_LINE_W-1:0] line);
    foreach (caches[h]) if (h != hart && caches[h].resident.exists(line)) return 1'b1;
    return 1'b0;
  endfunction

  // A read copy is never filled while another L1D holds the line locked, because the lock keeps
  // write permission until its unlock
  function bit can_share(int hart, bit [`NB_LINE_W-1:0] line);
    foreach (caches[h]) if (h != hart && caches[h].holds_lock(line)) return 1'b0;
    return 1'b1;
  endfunction

  // One fill of a line per cycle across the L1Ds, so that the grant of one never invalidates a
  // line that another has just reported filled
  function bit filled_elsewhere(int hart, bit [`NB_LINE_W-1:0] line);
    foreach (caches[h])
      if (h != hart && caches[h].fill_cycle == caches[h].now && caches[h].fill_line == line) return 1'b1;
    return 1'b0;
  endfunction

  // A read copy takes write permission from every other L1D
  function void share(int hart, bit [`NB_LINE_W-1:0] line);
    foreach (caches[h]) if (h != hart) caches[h].writable.delete(line);
  endfunction

  // Granting write permission invalidates every other copy
  function void own(int hart, bit [`NB_LINE_W-1:0] line);
    foreach (caches[h])
      if (h != hart && caches[h].resident.exists(line)) begin
        caches[h].external_invalidate(line);
        invalidations++;
      end
  endfunction

  // No other hart locks the line or still owes an invalidation of it, and every other copy can
  // be invalidated in this cycle, so that the grant never leaves a second copy behind
  function bit can_grant(int hart, bit [`NB_LINE_W-1:0] line);
    foreach (caches[h]) begin
      if (h == hart) continue;
      if (caches[h].holds_lock(line) || !caches[h].invalidated(line)) return 1'b0;
      if (caches[h].resident.exists(line) && !caches[h].can_invalidate_now(line)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------
  // Single-writer rule
  // ------------------------------------------------------------------------
  // A writable line is resident in its own L1D and in no other. A locked line is writable, and
  // agents hold no copies.
  function void check_line(bit [`NB_LINE_W-1:0] line, string where, longint cycle);
    checks++;
    foreach (caches[h]) begin
      if (!caches[h].writable.exists(line)) continue;
      if (!caches[h].resident.exists(line)) begin
        if (!reported.exists(line))
          nb_tb_fail($sformatf("coherence: line %h writable in hart %0d without being resident (%s, cycle %0d)",
                               line, h, where, cycle));
        reported[line] = 1'b1;
      end
      foreach (caches[o]) begin
        if (o == h || !caches[o].resident.exists(line)) continue;
        if (!reported.exists(line))
          nb_tb_fail($sformatf("coherence: line %h writable in hart %0d%s while resident in hart %0d (%s, cycle %0d)",
                               line, h, nb_tb_pick(caches[h].holds_lock(line), " and locked", ""), o,
                               where, cycle));
        reported[line] = 1'b1;
      end
    end
  endfunction

  // Every writable line once per cycle, at the start of the cycle
  function void check_cycle(longint cycle);
    if (cycle == checked_cycle) return;
    if (checked_cycle < 0) $display("coherence: single-writer rule checked in every cycle from cycle %0d", cycle);
    checked_cycle = cycle;
    foreach (caches[h]) foreach (caches[h].writable[line]) check_line(line, "start of the cycle", cycle);
  endfunction

  // ------------------------------------------------------------------------
  // Agents act on the memory directly
  // ------------------------------------------------------------------------
  // An agent store waits for a cycle in which every copy can go at once
  function bit agent_store(bit [`NB_PA_W-1:0] address, int size, bit [63:0] value);
    bit [`NB_LINE_W-1:0] line;
    line = address[`NB_PA_W-1:6];
    foreach (caches[h]) begin
      if (caches[h].locked && caches[h].locked_line == line) return 1'b0;
      if (caches[h].holds(line) && !caches[h].can_invalidate_now(line)) return 1'b0;
    end
    for (int i = 0; i < size; i++) mem.write(address + i, value[8*i+:8]);
    foreach (caches[h]) caches[h].remote_change(line);
    foreach (caches[h])
      if (caches[h].holds(line)) begin
        caches[h].external_invalidate(line);
        invalidations++;
      end
    agent_stores++;
    return 1'b1;
  endfunction

  function bit [63:0] agent_load(bit [`NB_PA_W-1:0] address, int size);
    bit [63:0] value;
    value = '0;
    for (int i = 0; i < size; i++) value[8*i+:8] = mem.read(address + i);
    return value;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Agent: a sequentially consistent thread without an LSU
// ----------------------------------------------------------------------------
class nb_tb_agent;

  nb_tb_coherence     coherence;
  nb_tb_litmus_op     code[$];
  bit [`NB_PA_W-1:0]  address[$];
  bit [63:0]          loaded[int];
  longint             start;
  int                 step_delay_max;
  longint             next_at;
  int                 pc;

  function new(nb_tb_coherence coherence);
    this.coherence = coherence;
  endfunction

  function void load_program(nb_tb_litmus_op ops[$], bit [`NB_PA_W-1:0] where[$], longint start,
                             int step_delay_max);
    code                = ops;
    address             = where;
    this.start          = start;
    this.step_delay_max = step_delay_max;
    next_at             = start;
    pc                  = 0;
    loaded.delete();
  endfunction

  function bit done();
    return pc >= code.size();
  endfunction

  function void step(longint cycle);
    nb_tb_litmus_op op;
    if (done() || cycle < next_at) return;
    op = code[pc];
    case (op.kind)
      NB_GRAPH_STORE: if (!coherence.agent_store(address[pc], 8, op.value)) return;
      NB_GRAPH_LOAD:  loaded[op.register_index] = coherence.agent_load(address[pc], 8);
      default: ;
    endcase
    pc++;
    next_at = cycle + 1 + $urandom_range(step_delay_max);
  endfunction

endclass
