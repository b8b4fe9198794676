// ============================================================================
// nb_tb_l1d.svh : L1D model with read, write and event ports
// ============================================================================

// ----------------------------------------------------------------------------
// Miss status holding register
// ----------------------------------------------------------------------------
class nb_tb_mshr;
  bit                   valid;
  bit [`NB_LINE_W-1:0]  line;
  longint               fill_at;
  longint               last_refusal;
  bit                   uncached;
  bit                   for_write;
  bit                   upgrade;
  bit                   filled;
  bit [`NB_PA_W-1:0]    address;
  bit [127:0]           data;
endclass

// ----------------------------------------------------------------------------
// Read in flight
// ----------------------------------------------------------------------------
class nb_tb_read;
  int                   port;
  longint               requested;
  bit [`NB_PA_W-1:0]    address;
  bit [1:0]             kind;
  bit                   mshr_valid;
  bit [`NB_MSHR_W-1:0]  mshr;
  bit [127:0]           data;
endclass

// ----------------------------------------------------------------------------
// Line write in flight
// ----------------------------------------------------------------------------
class nb_tb_write;
  longint               requested;
  bit [`NB_LINE_W-1:0]  line;
  bit [511:0]           data;
  bit [63:0]            mask;
  bit                   ordered;
  bit                   unlock;
  bit                   uncached;
endclass

// ----------------------------------------------------------------------------
// Slow uncached device, a new value on every read
// ----------------------------------------------------------------------------
class nb_tb_device;

  localparam int FIFO_DEPTH  = 16;
  localparam int LATENCY_MIN = 4;
  localparam int LATENCY_MAX = 60;

  bit [127:0]          fifo[$];

  // Reads not yet matched to a committed IO load, oldest first
  bit [`NB_PA_W-1:0]   served_address[$];
  bit [127:0]          served_data[$];

  int                  reads;
  int                  collected;

  function new();
    reset();
  endfunction

  // Reads of accesses lost to a reset are repeated after it
  function void reset();
    served_address.delete();
    served_data.delete();
  endfunction

  function int latency();
    return $urandom_range(LATENCY_MAX, LATENCY_MIN);
  endfunction

  function bit [127:0] read(bit [`NB_PA_W-1:0] address);
    bit [127:0] value;
    while (fifo.size() < FIFO_DEPTH) fifo.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
    value = fifo.pop_front();
    served_address.push_back(address);
    served_data.push_back(value);
    reads++;
    return value;
  endfunction

  // Raw bytes of the committed IO load, from its own device read
  function bit [63:0] collect(bit [`NB_PA_W-1:0] address, int bytes);
    bit [127:0] window;
    bit [63:0]  value;
    value = '0;
    if (served_address.size() == 0) begin
      nb_tb_fail($sformatf("IO load at PA %h committed without a device read", address));
      return value;
    end
    if (served_address[0] != address)
      nb_tb_fail($sformatf("IO load at PA %h committed, the next device read was at %h", address,
                           served_address[0]));
    window = served_data[0];
    void'(served_address.pop_front());
    void'(served_data.pop_front());
    collected++;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = window[8*(address[2:0]+i)+:8];
    return value;
  endfunction

  function void final_check();
    if (served_address.size() > 0)
      nb_tb_fail($sformatf("%0d device reads more than committed IO loads, first at PA %h",
                           served_address.size(), served_address[0]));
  endfunction

endclass

class nb_tb_l1d;

  localparam int MSHRS = 1 << `NB_MSHR_W;

  // A locked line is picked for invalidation at this multiple of the random rate, so that
  // deferrals happen in short runs as well
  localparam int LOCKED_INV_SCALE = 4;

  virtual nb_lsu_if     vif;
  nb_tb_cfg             cfg;
  nb_tb_mem             mem;
  nb_tb_device          device;
  nb_tb_coherence       coherence;
  int                   hart;

  bit                   resident[bit [`NB_LINE_W-1:0]];
  bit                   writable[bit [`NB_LINE_W-1:0]];
  bit                   fill_held[bit [`NB_LINE_W-1:0]];  // set by directed tests
  longint               last_inv[bit [`NB_LINE_W-1:0]];
  nb_tb_mshr            mshr[MSHRS];

  bit                   locked;
  bit [`NB_LINE_W-1:0]  locked_line;
  longint               locked_at;
  bit                   order_blocked;
  bit [`NB_LINE_W-1:0]  order_line;

  // Invalidation on the event port this cycle, and those held back
  longint               inv_cycle;
  longint               fill_cycle;
  bit [`NB_LINE_W-1:0]  fill_line;
  bit [`NB_LINE_W-1:0]  inv_line;
  bit [`NB_LINE_W-1:0]  deferred[$];
  longint               deferred_at[$];
  bit [`NB_LINE_W-1:0]  waiting[$];

  // Changes by other harts and own performed writes, for the timing rules
  longint               held_change_at[bit [`NB_LINE_W-1:0]];
  bit [`NB_LINE_W-1:0]  held_changes[$];
  longint               own_written_at[bit [`NB_PA_W-1:0]];

  // Load port request waiting for its tag, then reads waiting for the answer
  bit                   tag_wait[2];
  bit [`NB_PAGE_OFF_W-1:0] tag_wait_offset[2];
  longint               tag_wait_cycle[2];
  nb_tb_read            rp_wait;
  nb_tb_read            reads[$];
  nb_tb_write           writes[$];

  int                   load_reads;
  int                   load_hits;
  int                   replay_reads;
  int                   line_writes;
  int                   refusals;
  int                   invalidations;
  int                   fills;
  int                   permission_fills;
  int                   device_fills;
  int                   deferrals;
  int                   longest_deferral;
  int                   locks;

  // Unlocks that released a deferred invalidation, and new locks of that line after one
  int                   deferred_unlocks;
  int                   relocks;
  bit                   relock_armed;
  bit [`NB_LINE_W-1:0]  relock_line;

  longint               now;

  function void note(string text);
    if (cfg.trace) $display("%0d: L1D %s", now, text);
  endfunction

  // A single hart passes no shared memory and no coherence model
  function new(virtual nb_lsu_if vif, nb_tb_cfg cfg, nb_tb_mem shared = null,
               nb_tb_coherence coherence = null, int hart = 0);
    this.vif       = vif;
    this.cfg       = cfg;
    this.coherence = coherence;
    this.hart      = hart;
    if (shared != null) mem = shared;
    else mem = new();
    device    = new();
    inv_cycle  = -1;
    fill_cycle = -1;
    for (int m = 0; m < MSHRS; m++) mshr[m] = new();
    reset();
    if (coherence != null) coherence.attach(hart, this);
  endfunction

  // Contents and residency survive a reset, everything in flight does not. A reset drops the
  // lock, so the invalidations it held are performed.
  function void reset();
    for (int m = 0; m < MSHRS; m++) mshr[m].valid = 1'b0;
    release_lock();
    order_blocked = 1'b0;
    tag_wait[0]   = 1'b0;
    tag_wait[1]   = 1'b0;
    rp_wait       = null;
    reads.delete();
    writes.delete();
    held_changes.delete();
    device.reset();
  endfunction

  // A writable line is held by no other L1D, so warming a line takes write permission from the
  // others and gets it only when no other L1D holds the line. A line locked elsewhere is left
  // out.
  function void warm(bit [`NB_PA_W-1:0] address);
    bit [`NB_LINE_W-1:0] line;
    line = address[`NB_PA_W-1:6];
    if (coherence != null && !coherence.can_share(hart, line)) return;
    resident[line] = 1'b1;
    if (coherence != null) coherence.share(hart, line);
    if ($urandom_range(1) && (coherence == null || !coherence.held_elsewhere(hart, line)))
      writable[line] = 1'b1;
    if (coherence != null) coherence.check_line(line, "warm", now);
  endfunction

  function void drive_idle();
    vif.m_l1ld0_resp_valid = 1'b0;
    vif.m_l1ld1_resp_valid = 1'b0;
    vif.m_l1rp_resp_valid  = 1'b0;
    vif.m_l1wr_resp_valid  = 1'b0;
    vif.m_l1ld0_resp_code  = '0;
    vif.m_l1ld1_resp_code  = '0;
    vif.m_l1rp_resp_code   = '0;
    vif.m_l1wr_resp_code   = '0;
    vif.m_l1ld0_resp_mshr  = '0;
    vif.m_l1ld1_resp_mshr  = '0;
    vif.m_l1rp_resp_mshr   = '0;
    vif.m_l1wr_resp_mshr   = '0;
    vif.m_l1ld0_resp_data  = '0;
    vif.m_l1ld1_resp_data  = '0;
    vif.m_l1rp_resp_data   = '0;
    vif.s_l1ev_inv_valid   = 1'b0;
    vif.s_l1ev_inv_line    = '0;
    vif.s_l1ev_fill_valid  = 1'b0;
    vif.s_l1ev_fill_line   = '0;
    vif.s_l1ev_fill_mshr   = '0;
  endfunction

  function void drive_noise();
    vif.m_l1ld0_resp_valid = 1'b1;
    vif.m_l1ld1_resp_valid = 1'b1;
    vif.m_l1rp_resp_valid  = 1'b1;
    vif.m_l1wr_resp_valid  = 1'b1;
    vif.m_l1ld0_resp_code  = $urandom();
    vif.m_l1ld1_resp_code  = $urandom();
    vif.m_l1rp_resp_code   = $urandom();
    vif.m_l1wr_resp_code   = $urandom();
    vif.s_l1ev_inv_valid   = 1'b1;
    vif.s_l1ev_inv_line    = {$urandom(), $urandom()};
    vif.s_l1ev_fill_valid  = 1'b1;
    vif.s_l1ev_fill_line   = {$urandom(), $urandom()};
    vif.s_l1ev_fill_mshr   = $urandom();
  endfunction

  // ------------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------------
  // Bytes past the end of the line are don't-care and read as noise
  function bit [127:0] window(bit [`NB_PA_W-1:0] address);
    bit [`NB_PA_W-1:0] start;
    bit [127:0]        data;
    start = {address[`NB_PA_W-1:3], 3'b000};
    for (int i = 0; i < 16; i++) begin
      if (start[5:0] + i < 64) data[8*i+:8] = mem.read(start + i);
      else data[8*i+:8] = $urandom();
    end
    return data;
  endfunction

  function bit line_present(bit [`NB_LINE_W-1:0] line, longint requested);
    if (!resident.exists(line)) return 1'b0;
    if (line inside {waiting}) return 1'b0;
    if (last_inv.exists(line) && last_inv[line] >= requested) return 1'b0;
    return 1'b1;
  endfunction

  function int mshr_of(bit [`NB_LINE_W-1:0] line);
    for (int m = 0; m < MSHRS; m++)
      if (mshr[m].valid && !mshr[m].uncached && mshr[m].line == line) return m;
    return -1;
  endfunction

  function int mshr_free();
    int in_use;
    int free_list[$];
    in_use = 0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr[m].valid) in_use++;
      else free_list.push_back(m);
    end
    if (in_use >= cfg.l1_mshrs || free_list.size() == 0) return -1;
    return free_list[$urandom_range(free_list.size() - 1)];
  endfunction

  function void schedule_fill(int m, longint cycle);
    mshr[m].last_refusal = cycle;
    if (mshr[m].fill_at <= cycle)
      mshr[m].fill_at = cycle + 1 + $urandom_range(cfg.l1_fill_delay_max);
  endfunction

  // Miss for a cached line or for write permission: share the line's MSHR or take a new one,
  // -1 when none is free
  function int miss(bit [`NB_LINE_W-1:0] line, longint cycle, bit for_write);
    int m;
    m = mshr_of(line);
    if (m < 0) begin
      m = mshr_free();
      if (m < 0) return -1;
      mshr[m].valid     = 1'b1;
      mshr[m].line      = line;
      mshr[m].uncached  = 1'b0;
      mshr[m].for_write = 1'b0;
      mshr[m].upgrade   = 1'b0;
      mshr[m].filled    = 1'b0;
      mshr[m].fill_at   = 0;
    end
    if (for_write && !mshr[m].for_write && resident.exists(line) && !writable.exists(line))
      mshr[m].upgrade = 1'b1;
    mshr[m].for_write |= for_write;
    schedule_fill(m, cycle);
    return m;
  endfunction

  // ------------------------------------------------------------------------
  // Events of the cycle
  // ------------------------------------------------------------------------
  function void begin_cycle(longint cycle);
    now                   = cycle;
    vif.s_l1ev_fill_valid = 1'b0;
    vif.s_l1ev_fill_line  = {$urandom(), $urandom()};
    vif.s_l1ev_fill_mshr  = $urandom();
    vif.s_l1ev_inv_valid  = 1'b0;
    vif.s_l1ev_inv_line   = {$urandom(), $urandom()};
    held_changes.delete();
    if (coherence != null) coherence.check_cycle(cycle);
  endfunction

  // A line invalidated this cycle is filled no earlier than the next one
  function void events(longint cycle);
    int                  best;
    bit [`NB_LINE_W-1:0] candidates[$];
    bit [`NB_LINE_W-1:0] line;

    // Random invalidations of the locked line are held by the lock
    if (locked && $urandom_range(999) < LOCKED_INV_SCALE * cfg.l1_inv_per_mille)
      external_invalidate(locked_line);

    // One fill, the most overdue first, never ahead of an invalidation of its line
    best = -1;
    for (int m = 0; m < MSHRS; m++)
      if (mshr[m].valid && !mshr[m].filled && mshr[m].fill_at <= cycle &&
          !(inv_cycle == cycle && mshr[m].line == inv_line) &&
          (mshr[m].uncached || !(mshr[m].line inside {waiting})) &&
          (mshr[m].uncached || !fill_held.exists(mshr[m].line)) &&
          (mshr[m].uncached || !mshr[m].for_write || coherence == null ||
           coherence.can_grant(hart, mshr[m].line)) &&
          (mshr[m].uncached || mshr[m].for_write || coherence == null ||
           coherence.can_share(hart, mshr[m].line)) &&
          (mshr[m].uncached || coherence == null || !coherence.filled_elsewhere(hart, mshr[m].line)) &&
          (best < 0 || mshr[m].fill_at < mshr[best].fill_at)) best = m;
    if (best >= 0) begin
      if (mshr[best].last_refusal >= cycle)
        nb_tb_fail($sformatf("L1D rule 1: fill of MSHR %0d not after its miss response", best));
      vif.s_l1ev_fill_valid = 1'b1;
      vif.s_l1ev_fill_line  = mshr[best].line;
      fill_cycle            = cycle;
      fill_line             = mshr[best].line;
      vif.s_l1ev_fill_mshr  = best;
      fills++;
      note($sformatf("fill line %h MSHR %0d%s", mshr[best].line, best,
                     nb_tb_pick(mshr[best].upgrade, ", write permission", "")));
      if (mshr[best].uncached) begin
        mshr[best].filled = 1'b1;
        device_fills++;
      end else begin
        if (mshr[best].upgrade) permission_fills++;
        resident[mshr[best].line] = 1'b1;
        if (coherence == null) begin
          if (mshr[best].for_write || $urandom_range(1)) writable[mshr[best].line] = 1'b1;
        end else if (mshr[best].for_write ||
                     ($urandom_range(1) && !coherence.held_elsewhere(hart, mshr[best].line))) begin
          writable[mshr[best].line] = 1'b1;
          coherence.own(hart, mshr[best].line);
        end else coherence.share(hart, mshr[best].line);
        if (coherence != null) coherence.check_line(mshr[best].line, "fill", cycle);
        mshr[best].valid = 1'b0;
      end
    end

    // One invalidation, a held-back one first, else a random line that is neither locked nor
    // being filled
    if (inv_cycle == cycle) return;
    if (waiting.size() > 0) begin
      invalidate_now(waiting.pop_front());
      return;
    end
    if ($urandom_range(999) < cfg.l1_inv_per_mille) begin
      foreach (resident[l])
        if (!(locked && l == locked_line) && mshr_of(l) < 0 &&
            !(vif.s_l1ev_fill_valid && vif.s_l1ev_fill_line == l))
          candidates.push_back(l);
      if (candidates.size() > 0) begin
        line = candidates[$urandom_range(candidates.size() - 1)];
        external_invalidate(line);
      end
    end
  endfunction

  // ------------------------------------------------------------------------
  // Invalidation entry point, for random and coherence invalidations
  // ------------------------------------------------------------------------
  function bit holds(bit [`NB_LINE_W-1:0] line);
    return resident.exists(line) || mshr_of(line) >= 0;
  endfunction

  function bit holds_lock(bit [`NB_LINE_W-1:0] line);
    return locked && locked_line == line;
  endfunction

  // No invalidation of the line is waiting or held
  function bit invalidated(bit [`NB_LINE_W-1:0] line);
    return !(line inside {waiting}) && !(line inside {deferred});
  endfunction

  // Another hart or an agent changed bytes of the line in this cycle
  function void remote_change(bit [`NB_LINE_W-1:0] line);
    if (!holds(line)) return;
    held_change_at[line] = now;
    if (!(line inside {held_changes})) held_changes.push_back(line);
  endfunction

  function bit can_invalidate_now(bit [`NB_LINE_W-1:0] line);
    return inv_cycle != now && !(locked && line == locked_line);
  endfunction

  // A locked line waits for its unlock, and a second invalidation in one cycle for the next
  // free cycle
  function void external_invalidate(bit [`NB_LINE_W-1:0] line);
    if (locked && line == locked_line) begin
      if (line inside {deferred}) return;
      deferred.push_back(line);
      deferred_at.push_back(now);
      deferrals++;
      note($sformatf("invalidation of locked line %h deferred", line));
    end else if (inv_cycle == now) begin
      if (!(line inside {waiting})) waiting.push_back(line);
    end else invalidate_now(line);
  endfunction

  function void invalidate_now(bit [`NB_LINE_W-1:0] line);
    if (holds_lock(line)) nb_tb_fail($sformatf("L1D model: invalidation of locked line %h", line));
    resident.delete(line);
    writable.delete(line);
    last_inv[line]       = now;
    inv_cycle            = now;
    inv_line             = line;
    vif.s_l1ev_inv_valid = 1'b1;
    vif.s_l1ev_inv_line  = line;
    invalidations++;
    note($sformatf("invalidate line %h", line));
  endfunction

  function void release_lock();
    if (locked && deferred.size() > 0) begin
      deferred_unlocks++;
      relock_armed = 1'b1;
      relock_line  = locked_line;
    end
    locked = 1'b0;
    foreach (deferred_at[i])
      if (now - deferred_at[i] > longest_deferral) longest_deferral = now - deferred_at[i];
    deferred_at.delete();
    while (deferred.size() > 0) waiting.push_back(deferred.pop_front());
  endfunction

  // ------------------------------------------------------------------------
  // Line writes, answered two cycles after the request
  // ------------------------------------------------------------------------
  function void write_response(longint cycle);
    nb_tb_write write;
    bit [1:0]   code;
    int         m;

    vif.m_l1wr_resp_valid = 1'b0;
    vif.m_l1wr_resp_code  = $urandom();
    vif.m_l1wr_resp_mshr  = $urandom();
    if (writes.size() == 0 || writes[0].requested + 2 != cycle) return;
    write = writes.pop_front();
    line_writes++;
    m     = 0;

    if (write.uncached) code = `NB_WRESP_DONE;
    else if (write.unlock && locked && write.line == locked_line) code = `NB_WRESP_DONE;
    else if (write.mask == '0) code = `NB_WRESP_DONE;
    else if (write.ordered && order_blocked && write.line != order_line) code = `NB_WRESP_ORDER;
    else if (coherence != null && coherence.locked_elsewhere(hart, write.line)) begin
      m = miss(write.line, cycle, 1'b1);
      code = (m < 0) ? `NB_WRESP_BUSY : `NB_WRESP_MISS;
      if (m < 0) m = $urandom();
      else coherence.claim(hart, write.line);
    end else if (line_present(write.line, write.requested) && writable.exists(write.line))
      code = `NB_WRESP_DONE;
    else begin
      m = miss(write.line, cycle, 1'b1);
      code = (m < 0) ? `NB_WRESP_BUSY : `NB_WRESP_MISS;
      if (m < 0) m = $urandom();
    end

    if (write.unlock && locked && write.line == locked_line) begin
      if (code != `NB_WRESP_DONE) nb_tb_fail("L1D rule 2: unlocking write refused");
      release_lock();
    end
    if (write.ordered) begin
      if (code == `NB_WRESP_DONE && order_blocked && write.line == order_line)
        order_blocked = 1'b0;
      else if (code == `NB_WRESP_MISS || code == `NB_WRESP_BUSY) begin
        order_blocked = 1'b1;
        order_line    = write.line;
      end
    end

    if (code == `NB_WRESP_DONE && !write.uncached && write.mask != '0 &&
        held_change_at.exists(write.line) && held_change_at[write.line] >= write.requested)
      nb_tb_fail($sformatf("L1D rule 3: write to line %h requested in cycle %0d done after the line changed in cycle %0d",
                           write.line, write.requested, held_change_at[write.line]));
    if (code == `NB_WRESP_DONE) begin
      for (int j = 0; j < 64; j++)
        if (write.mask[j]) begin
          mem.write({write.line, 6'(j)}, write.data[8*j+:8]);
          own_written_at[{write.line, 6'(j)}] = cycle;
        end
      if (coherence != null && !write.uncached && write.mask != '0)
        coherence.performed_write(hart, write.line);
      if (coherence != null && write.mask != '0)
        coherence.written(hart, write.line, write.mask, write.data);
    end else refusals++;

    vif.m_l1wr_resp_valid = 1'b1;
    vif.m_l1wr_resp_code  = code;
    vif.m_l1wr_resp_mshr  = m;
    note($sformatf("write line %h mask %h%s%s%s answered %0d MSHR %0d", write.line, write.mask,
                   nb_tb_pick(write.ordered, " ordered", ""),
                   nb_tb_pick(write.unlock, " unlock", ""),
                   nb_tb_pick(write.uncached, " uncached", ""), code, m));
  endfunction

  // ------------------------------------------------------------------------
  // Reads, answered two cycles after the request
  // ------------------------------------------------------------------------
  function void read_answer(nb_tb_read read, longint cycle, output bit [1:0] code,
                            output bit [`NB_MSHR_W-1:0] id, output bit [127:0] data);
    bit [`NB_LINE_W-1:0] line;
    int                  m;

    line = read.address[`NB_PA_W-1:6];
    data = {$urandom(), $urandom(), $urandom(), $urandom()};
    id   = $urandom();

    // Uncached reads reach the device once, a miss keeps the data for collection
    if (read.kind == `NB_RKIND_UNCACHED) begin
      if (read.mshr_valid) begin
        m = read.mshr;
        if (!mshr[m].valid || !mshr[m].uncached || !mshr[m].filled ||
            mshr[m].address != read.address) begin
          nb_tb_fail($sformatf("L1D: uncached read names MSHR %0d, which holds nothing for %h",
                               m, read.address));
          code = `NB_RESP_RETRY;
          return;
        end
        code          = `NB_RESP_HIT;
        data          = mshr[m].data;
        mshr[m].valid = 1'b0;
        return;
      end
      // A slow access is answered miss and its data kept under the MSHR until collected
      if ($urandom_range(99) < cfg.l1_uncached_miss_pct) begin
        m = mshr_free();
        if (m < 0) begin
          code = `NB_RESP_RETRY;
          return;
        end
        mshr[m].valid        = 1'b1;
        mshr[m].uncached     = 1'b1;
        mshr[m].upgrade      = 1'b0;
        mshr[m].filled       = 1'b0;
        mshr[m].line         = line;
        mshr[m].address      = read.address;
        mshr[m].data         = device.read(read.address);
        mshr[m].last_refusal = cycle;
        mshr[m].fill_at      = read.requested + device.latency();
        code = `NB_RESP_MISS;
        id   = m;
        return;
      end
      code = `NB_RESP_HIT;
      data = device.read(read.address);
      return;
    end

    if ($urandom_range(99) < cfg.l1_retry_pct) begin
      code = `NB_RESP_RETRY;
      return;
    end
    if (read.kind == `NB_RKIND_LOCKED && coherence != null &&
        coherence.locked_elsewhere(hart, line)) begin
      code = `NB_RESP_RETRY;
      return;
    end
    // A locked read needs write permission, and gaining it is reported as a fill
    if (line_present(line, read.requested) &&
        (read.kind != `NB_RKIND_LOCKED || writable.exists(line))) begin
      if (last_inv.exists(line) && last_inv[line] >= read.requested)
        nb_tb_fail($sformatf("L1D rule 4: hit on line %h invalidated after the request", line));
      code = `NB_RESP_HIT;
      data = read.data;
      if (read.kind == `NB_RKIND_LOCKED && read.port == 2) begin
        if (locked && locked_line != line)
          nb_tb_fail($sformatf("L1D: second lock while %h is locked", locked_line));
        locked      = 1'b1;
        locked_line = line;
        locked_at   = cycle;
        locks++;
        if (relock_armed && relock_line == line) relocks++;
        relock_armed = 1'b0;
      end
      return;
    end
    m = miss(line, cycle, read.kind == `NB_RKIND_LOCKED);
    if (m < 0) code = `NB_RESP_RETRY;
    else begin
      code = `NB_RESP_MISS;
      id   = m;
    end
  endfunction

  // Rules 3 and 5 for a hit: no change by another hart since the request, and every byte
  // as memory holds it, except bytes of own writes performed after the request
  function void check_hit(nb_tb_read read, bit [127:0] data, longint cycle);
    bit [`NB_LINE_W-1:0] line;
    bit [`NB_PA_W-1:0]   start;
    bit [`NB_PA_W-1:0]   address;
    line  = read.address[`NB_PA_W-1:6];
    start = {read.address[`NB_PA_W-1:3], 3'b000};
    if (held_change_at.exists(line) && held_change_at[line] >= read.requested)
      nb_tb_fail($sformatf("L1D rule 3: hit on line %h requested in cycle %0d, changed by another hart in cycle %0d",
                           line, read.requested, held_change_at[line]));
    for (int i = 0; i < 16; i++) begin
      if (start[5:0] + i >= 64) break;
      address = start + i;
      if (data[8*i+:8] == mem.read(address)) continue;
      if (own_written_at.exists(address) && own_written_at[address] > read.requested) continue;
      nb_tb_fail($sformatf("L1D rule 5: read of %h requested in cycle %0d returns %h at PA %h, memory holds %h",
                           read.address, read.requested, data[8*i+:8], address, mem.read(address)));
      break;
    end
  endfunction

  function void read_response(longint cycle);
    bit [1:0]            code[3];
    bit [`NB_MSHR_W-1:0] id[3];
    bit [127:0]          data[3];
    bit                  valid[3];
    nb_tb_read           read;

    for (int p = 0; p < 3; p++) begin
      valid[p] = 1'b0;
      code[p]  = $urandom();
      id[p]    = $urandom();
      data[p]  = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    while (reads.size() > 0 && reads[0].requested + 2 == cycle) begin
      read = reads.pop_front();
      if (valid[read.port]) nb_tb_fail($sformatf("L1D model: two answers on port %0d", read.port));
      valid[read.port] = 1'b1;
      read_answer(read, cycle, code[read.port], id[read.port], data[read.port]);
      if (code[read.port] == `NB_RESP_HIT && read.kind != `NB_RKIND_UNCACHED)
        check_hit(read, data[read.port], cycle);
      note($sformatf("port %0d read %h kind %0d answered %0d MSHR %0d data %h", read.port,
                     read.address, read.kind, code[read.port], id[read.port], data[read.port]));
      if (read.port < 2) begin
        load_reads++;
        if (code[read.port] == `NB_RESP_HIT) load_hits++;
      end else replay_reads++;
    end

    vif.m_l1ld0_resp_valid = valid[0];
    vif.m_l1ld0_resp_code  = code[0];
    vif.m_l1ld0_resp_mshr  = id[0];
    vif.m_l1ld0_resp_data  = data[0];
    vif.m_l1ld1_resp_valid = valid[1];
    vif.m_l1ld1_resp_code  = code[1];
    vif.m_l1ld1_resp_mshr  = id[1];
    vif.m_l1ld1_resp_data  = data[1];
    vif.m_l1rp_resp_valid  = valid[2];
    vif.m_l1rp_resp_code   = code[2];
    vif.m_l1rp_resp_mshr   = id[2];
    vif.m_l1rp_resp_data   = data[2];
  endfunction

  // ------------------------------------------------------------------------
  // Answers and events at the start of a cycle
  // ------------------------------------------------------------------------
  function void drive(longint cycle);
    begin_cycle(cycle);
    events(cycle);
    write_response(cycle);
    read_response(cycle);
  endfunction

  // ------------------------------------------------------------------------
  // Requests at the end of a cycle, once the tag path has settled
  // ------------------------------------------------------------------------
  function void sample(longint cycle);
    nb_tb_read  read;
    nb_tb_write write;
    bit         request[2];
    bit [`NB_PAGE_OFF_W-1:0] offset[2];
    bit [`NB_PA_W-13:0]      ppn[2];
    bit                      kill[2];

    now        = cycle;
    check_events();
    request[0] = vif.m_l1ld0_req_valid;
    offset[0]  = vif.m_l1ld0_req_offset;
    ppn[0]     = vif.m_l1ld0_tag_ppn;
    kill[0]    = vif.m_l1ld0_tag_kill;
    request[1] = vif.m_l1ld1_req_valid;
    offset[1]  = vif.m_l1ld1_req_offset;
    ppn[1]     = vif.m_l1ld1_tag_ppn;
    kill[1]    = vif.m_l1ld1_tag_kill;

    // Tags of last cycle's load requests
    for (int p = 0; p < 2; p++) begin
      if (tag_wait[p] && !kill[p]) begin
        read            = new();
        read.port       = p;
        read.requested  = tag_wait_cycle[p];
        read.address    = {ppn[p], tag_wait_offset[p]};
        read.kind       = `NB_RKIND_REPLAY;
        read.mshr_valid = 1'b0;
        read.data       = window(read.address);
        reads.push_back(read);
      end
      tag_wait[p]        = request[p];
      tag_wait_offset[p] = offset[p];
      tag_wait_cycle[p]  = cycle;
    end
    if (rp_wait != null) begin
      rp_wait.data = window(rp_wait.address);
      reads.push_back(rp_wait);
      rp_wait = null;
    end
    if (vif.m_l1rp_req_valid) begin
      rp_wait            = new();
      rp_wait.port       = 2;
      rp_wait.requested  = cycle;
      rp_wait.address    = vif.m_l1rp_req_addr;
      rp_wait.kind       = vif.m_l1rp_req_kind;
      rp_wait.mshr_valid = vif.m_l1rp_req_mshr_valid;
      rp_wait.mshr       = vif.m_l1rp_req_mshr;
    end

    if (vif.m_l1wr_req_valid) begin
      foreach (writes[i])
        if (writes[i].line == vif.m_l1wr_req_line)
          nb_tb_fail($sformatf("line write to %h while an older write to it is unanswered",
                               vif.m_l1wr_req_line));
      write           = new();
      write.requested = cycle;
      write.line      = vif.m_l1wr_req_line;
      write.data      = vif.m_l1wr_req_data;
      write.mask      = vif.m_l1wr_req_mask;
      write.ordered   = vif.m_l1wr_req_ordered;
      write.unlock    = vif.m_l1wr_req_unlock;
      write.uncached  = vif.m_l1wr_req_uncached;
      writes.push_back(write);
    end
  endfunction

  // Rule 3 on the event port: a change by another hart is reported as an invalidation in its own
  // cycle, and a line is never filled in the cycle it is invalidated
  function void check_events();
    foreach (held_changes[i])
      if (!(vif.s_l1ev_inv_valid && vif.s_l1ev_inv_line == held_changes[i]))
        nb_tb_fail($sformatf("L1D rule 3: line %h changed by another hart in cycle %0d with no invalidation reported",
                             held_changes[i], now));
    if (vif.s_l1ev_inv_valid && vif.s_l1ev_fill_valid && vif.s_l1ev_inv_line == vif.s_l1ev_fill_line)
      nb_tb_fail($sformatf("L1D rule 3: line %h filled in the cycle of its invalidation", vif.s_l1ev_inv_line));
    held_changes.delete();
  endfunction

  function void final_check();
    device.final_check();
    if (locked) nb_tb_fail($sformatf("line %h is still locked at the end, since cycle %0d",
                                     locked_line, locked_at));
    if (waiting.size() > 0 || deferred.size() > 0)
      nb_tb_fail($sformatf("%0d invalidations never reported", waiting.size() + deferred.size()));
  endfunction

  function bit idle();
    return reads.size() == 0 && writes.size() == 0 && rp_wait == null && !tag_wait[0] &&
           !tag_wait[1] && waiting.size() == 0;
  endfunction

endclass
