// ============================================================================
// nb_tb_hold.svh : port check of the hold after a squash
// ============================================================================

class nb_tb_squash_hold;

  virtual nb_lsu_if vif;
  nb_tb_rob         rob;

  // Squashed load whose flush is still to come
  nb_tb_inst        held;
  longint           squash_cycle;
  int               ready_limit;

  int               holds;
  int               ended_by_flush;
  int               ended_empty;

  function new(virtual nb_lsu_if vif, nb_tb_rob rob);
    this.vif = vif;
    this.rob = rob;
    held     = null;
  endfunction

  function int position_of(nb_tb_inst inst);
    int at;
    at = rob.position(inst.tag);
    return (at >= 0 && rob.window[at] == inst) ? at : -1;
  endfunction

  // LQ entries from the LQ head up to and including the held load
  function int entries_to(int at);
    int count;
    count = 0;
    for (int i = 0; i <= at; i++) if (rob.window[i].op.takes_lq()) count++;
    return count;
  endfunction

  // The hold ends when the held load has left or nothing younger is left in the window
  function void update(int at);
    if (at < 0) begin
      held = null;
      return;
    end
    if (at + 1 >= rob.window.size()) begin
      ended_empty++;
      held = null;
      return;
    end
    ready_limit = entries_to(at);
  endfunction

  // Called at the end of every cycle in which the ROB model runs
  function void sample(longint cycle);
    nb_tb_inst inst;

    // Nothing read or passed after the squash cycle
    if (held != null && cycle > squash_cycle) begin
      if (vif.m_l1rp_req_valid && vif.m_l1rp_req_kind == `NB_RKIND_REPLAY)
        nb_tb_fail($sformatf("replay read of PA %h in cycle %0d, while squashed tag %h waits for its flush",
                             vif.m_l1rp_req_addr, cycle, held.tag));
      if (vif.m_cready_lq > ready_limit)
        nb_tb_fail($sformatf("commit-ready LQ count %0d in cycle %0d passes squashed tag %h, at most %0d",
                             vif.m_cready_lq, cycle, held.tag, ready_limit));
    end

    // A flush at or before the tag after the held load ends the hold
    if (held != null && vif.s_flush_valid &&
        nb_tb_rob::age(vif.s_flush_tag, vif.s_head_tag) <=
        nb_tb_rob::age(held.tag, vif.s_head_tag) + 1) begin
      ended_by_flush++;
      held = null;
    end

    if (held != null && position_of(held) < 0) held = null;

    if (vif.m_squash_valid) begin
      inst = rob.find(vif.m_squash_tag);
      if (inst != null && (held == null || position_of(inst) < position_of(held))) begin
        held         = inst;
        squash_cycle = cycle;
        holds++;
      end
    end

    if (held != null) update(position_of(held));
  endfunction

endclass
