// ============================================================================
// nb_tb_tlb.svh : DTLB model for the three AGU ports
// ============================================================================

class nb_tb_tlb;

  virtual nb_lsu_if vif;
  nb_tb_cfg         cfg;
  nb_tb_pagemap     pagemap;

  bit               present[bit [51:0]];
  longint           pending[bit [51:0]];
  longint           walk_at;

  bit               request_valid[3];
  bit [63:0]        request_vaddr[3];
  bit               request_store[3];

  int               requests;
  int               misses;
  int               walks;
  int               faults;

  function new(virtual nb_lsu_if vif, nb_tb_cfg cfg, nb_tb_pagemap pagemap);
    this.vif     = vif;
    this.cfg     = cfg;
    this.pagemap = pagemap;
    reset();
  endfunction

  // Translations survive a reset, walks in flight do not
  function void reset();
    pending.delete();
    walk_at = -1;
    for (int p = 0; p < 3; p++) request_valid[p] = 1'b0;
  endfunction

  function void drive_idle();
    vif.m_tlb0_resp_hit   = 1'b0;
    vif.m_tlb1_resp_hit   = 1'b0;
    vif.m_tlb2_resp_hit   = 1'b0;
    vif.m_tlb0_resp_fault = '0;
    vif.m_tlb1_resp_fault = '0;
    vif.m_tlb2_resp_fault = '0;
    vif.m_tlb0_resp_io    = 1'b0;
    vif.m_tlb1_resp_io    = 1'b0;
    vif.m_tlb2_resp_io    = 1'b0;
    vif.m_tlb0_resp_paddr = '0;
    vif.m_tlb1_resp_paddr = '0;
    vif.m_tlb2_resp_paddr = '0;
    vif.m_tlb_walk_done   = 1'b0;
  endfunction

  function void drive_noise();
    vif.m_tlb0_resp_hit   = 1'b1;
    vif.m_tlb1_resp_hit   = 1'b1;
    vif.m_tlb2_resp_hit   = 1'b1;
    vif.m_tlb0_resp_paddr = {$urandom(), $urandom()};
    vif.m_tlb1_resp_paddr = {$urandom(), $urandom()};
    vif.m_tlb2_resp_paddr = {$urandom(), $urandom()};
    vif.m_tlb_walk_done   = 1'b1;
  endfunction

  function void sample();
    request_valid[0] = vif.m_tlb0_req_valid;
    request_vaddr[0] = vif.m_tlb0_req_vaddr;
    request_store[0] = vif.m_tlb0_req_store;
    request_valid[1] = vif.m_tlb1_req_valid;
    request_vaddr[1] = vif.m_tlb1_req_vaddr;
    request_store[1] = vif.m_tlb1_req_store;
    request_valid[2] = vif.m_tlb2_req_valid;
    request_vaddr[2] = vif.m_tlb2_req_vaddr;
    request_store[2] = vif.m_tlb2_req_store;
  endfunction

  // Walk-done, then answers to last cycle's requests
  function void drive(longint cycle);
    bit                hit[3];
    bit [`NB_PA_W-1:0] paddr[3];
    bit [1:0]          fault[3];
    bit                io[3];
    bit [51:0]         vpn;
    bit [51:0]         answered[$];

    // Walk-done answers only the misses reported before it
    vif.m_tlb_walk_done = 1'b0;
    if (walk_at == cycle || (walk_at < 0 && $urandom_range(299) == 0)) begin
      vif.m_tlb_walk_done = 1'b1;
      walks++;
      foreach (pending[v]) if (pending[v] < cycle) answered.push_back(v);
      foreach (answered[i]) begin
        present[answered[i]] = 1'b1;
        pending.delete(answered[i]);
      end
      walk_at = -1;
    end

    for (int p = 0; p < 3; p++) begin
      hit[p]   = 1'b0;
      paddr[p] = {$urandom(), $urandom()};
      fault[p] = `NB_TLB_OK;
      io[p]    = $urandom_range(1);
      if (request_valid[p]) begin
        requests++;
        vpn = request_vaddr[p][63:12];
        if (present.exists(vpn) && $urandom_range(99) < cfg.tlb_miss_pct) present.delete(vpn);

        // A fault is found by a walk as well, so the first request for a faulting page is
        // answered either way, and a miss is answered with the fault once its walk is done
        if (!pagemap.pages.exists(vpn) || pagemap.pages[vpn].fault != `NB_TLB_OK) begin
          if (!present.exists(vpn) && !pending.exists(vpn) && $urandom_range(1)) present[vpn] = 1'b1;
          if (present.exists(vpn)) begin
            hit[p]   = 1'b1;
            fault[p] = pagemap.pages.exists(vpn) ? pagemap.pages[vpn].fault : `NB_TLB_PAGE;
            io[p]    = 1'b0;
            faults++;
          end else begin
            misses++;
            fault[p]     = pagemap.pages.exists(vpn) ? pagemap.pages[vpn].fault : `NB_TLB_PAGE;
            io[p]        = 1'b0;
            pending[vpn] = cycle;
          end
        end else begin
          if (present.exists(vpn)) begin
            hit[p]   = 1'b1;
            paddr[p] = {pagemap.pages[vpn].ppn, request_vaddr[p][11:0]};
            io[p]    = pagemap.pages[vpn].io;
          end else begin
            misses++;
            io[p]        = 1'b0;
            pending[vpn] = cycle;
          end
        end
      end
    end

    if (pending.num() > 0 && walk_at < 0) walk_at = cycle + 1 + $urandom_range(cfg.walk_delay_max);

    for (int p = 0; p < 3; p++)
      if (request_valid[p] && cfg.trace)
        $display("%0d: DTLB port %0d %h: hit %0d fault %0d io %0d PA %h", cycle, p,
                 request_vaddr[p], hit[p], fault[p], io[p], paddr[p]);
    if (vif.m_tlb_walk_done && cfg.trace) $display("%0d: DTLB walk done", cycle);

    vif.m_tlb0_resp_hit   = hit[0];
    vif.m_tlb0_resp_paddr = paddr[0];
    vif.m_tlb0_resp_fault = fault[0];
    vif.m_tlb0_resp_io    = io[0];
    vif.m_tlb1_resp_hit   = hit[1];
    vif.m_tlb1_resp_paddr = paddr[1];
    vif.m_tlb1_resp_fault = fault[1];
    vif.m_tlb1_resp_io    = io[1];
    vif.m_tlb2_resp_hit   = hit[2];
    vif.m_tlb2_resp_paddr = paddr[2];
    vif.m_tlb2_resp_fault = fault[2];
    vif.m_tlb2_resp_io    = io[2];
  endfunction

endclass
