// ============================================================================
// tb_top.sv : LSU top-level testbench
// ============================================================================
`include "nb_tb_defs.svh"

`default_nettype none

module tb;

  import nb_tb_pkg::*;

  localparam int     HALF_PERIOD = 5;
  localparam longint MAX_CYCLES  = 2000000;

  logic        clk = 1'b0;
  logic        hart1_on = 1'b0;
  logic        clk1;
  nb_tb_env    env;
  nb_tb_system system;
  string       test;

  always #HALF_PERIOD clk = ~clk;

  // The second hart gets no clock in single-hart tests, which keeps their run time
  assign clk1 = clk & hart1_on;

  nb_lsu_if lsu_if (.clk(clk));
  nb_lsu_if lsu_if1 (.clk(clk));

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  nb_lsu #(
      .LQ_DEPTH  (`NB_TB_LQ_DEPTH),
      .SQ_DEPTH  (`NB_TB_SQ_DEPTH),
      .SB_ENTRIES(`NB_TB_SB_ENTRIES),
      .EPOCH_W   (`NB_TB_EPOCH_W),
      .SEQ_W     (`NB_TB_SEQ_W),
      .GRAN_SET_W(`NB_TB_GRAN_SET_W)
  ) dut (
      .clk                     (clk),
      .rst                     (lsu_if.rst),
      .s_alloc_valid           (lsu_if.s_alloc_valid),
      .s_alloc_tag             (lsu_if.s_alloc_tag),
      .s_alloc_op              (lsu_if.s_alloc_op),
      .s_alloc_func            (lsu_if.s_alloc_func),
      .s_alloc_size            (lsu_if.s_alloc_size),
      .s_alloc_signed          (lsu_if.s_alloc_signed),
      .s_alloc_aq              (lsu_if.s_alloc_aq),
      .s_alloc_rl              (lsu_if.s_alloc_rl),
      .s_alloc_pc              (lsu_if.s_alloc_pc),
      .s_alloc_lq_idx          (lsu_if.s_alloc_lq_idx),
      .s_alloc_sq_idx          (lsu_if.s_alloc_sq_idx),
      .s_alloc_lq_free         (lsu_if.s_alloc_lq_free),
      .s_alloc_sq_free         (lsu_if.s_alloc_sq_free),
      .s_ld0_valid             (lsu_if.s_ld0_valid),
      .s_ld0_ready             (lsu_if.s_ld0_ready),
      .s_ld0_tag               (lsu_if.s_ld0_tag),
      .s_ld0_lq_idx            (lsu_if.s_ld0_lq_idx),
      .s_ld0_base              (lsu_if.s_ld0_base),
      .s_ld0_offset            (lsu_if.s_ld0_offset),
      .s_ld1_valid             (lsu_if.s_ld1_valid),
      .s_ld1_ready             (lsu_if.s_ld1_ready),
      .s_ld1_tag               (lsu_if.s_ld1_tag),
      .s_ld1_lq_idx            (lsu_if.s_ld1_lq_idx),
      .s_ld1_base              (lsu_if.s_ld1_base),
      .s_ld1_offset            (lsu_if.s_ld1_offset),
      .s_sta_valid             (lsu_if.s_sta_valid),
      .s_sta_ready             (lsu_if.s_sta_ready),
      .s_sta_tag               (lsu_if.s_sta_tag),
      .s_sta_sq_idx            (lsu_if.s_sta_sq_idx),
      .s_sta_base              (lsu_if.s_sta_base),
      .s_sta_offset            (lsu_if.s_sta_offset),
      .s_std_valid             (lsu_if.s_std_valid),
      .s_std_ready             (lsu_if.s_std_ready),
      .s_std_sq_idx            (lsu_if.s_std_sq_idx),
      .s_std_data              (lsu_if.s_std_data),
      .m_ld0_wake_valid        (lsu_if.m_ld0_wake_valid),
      .m_ld0_wake_tag          (lsu_if.m_ld0_wake_tag),
      .m_ld0_wb_valid          (lsu_if.m_ld0_wb_valid),
      .m_ld0_wb_tag            (lsu_if.m_ld0_wb_tag),
      .m_ld0_wb_data           (lsu_if.m_ld0_wb_data),
      .m_ld0_wb_fault          (lsu_if.m_ld0_wb_fault),
      .m_ld0_cancel            (lsu_if.m_ld0_cancel),
      .m_ld1_wake_valid        (lsu_if.m_ld1_wake_valid),
      .m_ld1_wake_tag          (lsu_if.m_ld1_wake_tag),
      .m_ld1_wb_valid          (lsu_if.m_ld1_wb_valid),
      .m_ld1_wb_tag            (lsu_if.m_ld1_wb_tag),
      .m_ld1_wb_data           (lsu_if.m_ld1_wb_data),
      .m_ld1_wb_fault          (lsu_if.m_ld1_wb_fault),
      .m_ld1_cancel            (lsu_if.m_ld1_cancel),
      .m_late_valid            (lsu_if.m_late_valid),
      .m_late_tag              (lsu_if.m_late_tag),
      .m_late_data             (lsu_if.m_late_data),
      .s_commit_valid          (lsu_if.s_commit_valid),
      .s_commit_tag            (lsu_if.s_commit_tag),
      .m_cready_lq             (lsu_if.m_cready_lq),
      .m_cready_sq             (lsu_if.m_cready_sq),
      .m_fault_valid           (lsu_if.m_fault_valid),
      .m_fault_tag             (lsu_if.m_fault_tag),
      .m_fault_cause           (lsu_if.m_fault_cause),
      .m_fault_vaddr           (lsu_if.m_fault_vaddr),
      .s_flush_valid           (lsu_if.s_flush_valid),
      .s_flush_tag             (lsu_if.s_flush_tag),
      .s_head_tag              (lsu_if.s_head_tag),
      .m_squash_valid          (lsu_if.m_squash_valid),
      .m_squash_tag            (lsu_if.m_squash_tag),
      .m_tlb0_req_valid        (lsu_if.m_tlb0_req_valid),
      .m_tlb0_req_vaddr        (lsu_if.m_tlb0_req_vaddr),
      .m_tlb0_req_store        (lsu_if.m_tlb0_req_store),
      .m_tlb0_resp_hit         (lsu_if.m_tlb0_resp_hit),
      .m_tlb0_resp_paddr       (lsu_if.m_tlb0_resp_paddr),
      .m_tlb0_resp_fault       (lsu_if.m_tlb0_resp_fault),
      .m_tlb0_resp_io          (lsu_if.m_tlb0_resp_io),
      .m_tlb1_req_valid        (lsu_if.m_tlb1_req_valid),
      .m_tlb1_req_vaddr        (lsu_if.m_tlb1_req_vaddr),
      .m_tlb1_req_store        (lsu_if.m_tlb1_req_store),
      .m_tlb1_resp_hit         (lsu_if.m_tlb1_resp_hit),
      .m_tlb1_resp_paddr       (lsu_if.m_tlb1_resp_paddr),
      .m_tlb1_resp_fault       (lsu_if.m_tlb1_resp_fault),
      .m_tlb1_resp_io          (lsu_if.m_tlb1_resp_io),
      .m_tlb2_req_valid        (lsu_if.m_tlb2_req_valid),
      .m_tlb2_req_vaddr        (lsu_if.m_tlb2_req_vaddr),
      .m_tlb2_req_store        (lsu_if.m_tlb2_req_store),
      .m_tlb2_resp_hit         (lsu_if.m_tlb2_resp_hit),
      .m_tlb2_resp_paddr       (lsu_if.m_tlb2_resp_paddr),
      .m_tlb2_resp_fault       (lsu_if.m_tlb2_resp_fault),
      .m_tlb2_resp_io          (lsu_if.m_tlb2_resp_io),
      .m_tlb_walk_done         (lsu_if.m_tlb_walk_done),
      .m_l1ld0_req_valid       (lsu_if.m_l1ld0_req_valid),
      .m_l1ld0_req_offset      (lsu_if.m_l1ld0_req_offset),
      .m_l1ld0_req_size        (lsu_if.m_l1ld0_req_size),
      .m_l1ld0_tag_ppn         (lsu_if.m_l1ld0_tag_ppn),
      .m_l1ld0_tag_kill        (lsu_if.m_l1ld0_tag_kill),
      .m_l1ld0_resp_valid      (lsu_if.m_l1ld0_resp_valid),
      .m_l1ld0_resp_code       (lsu_if.m_l1ld0_resp_code),
      .m_l1ld0_resp_mshr       (lsu_if.m_l1ld0_resp_mshr),
      .m_l1ld0_resp_data       (lsu_if.m_l1ld0_resp_data),
      .m_l1ld1_req_valid       (lsu_if.m_l1ld1_req_valid),
      .m_l1ld1_req_offset      (lsu_if.m_l1ld1_req_offset),
      .m_l1ld1_req_size        (lsu_if.m_l1ld1_req_size),
      .m_l1ld1_tag_ppn         (lsu_if.m_l1ld1_tag_ppn),
      .m_l1ld1_tag_kill        (lsu_if.m_l1ld1_tag_kill),
      .m_l1ld1_resp_valid      (lsu_if.m_l1ld1_resp_valid),
      .m_l1ld1_resp_code       (lsu_if.m_l1ld1_resp_code),
      .m_l1ld1_resp_mshr       (lsu_if.m_l1ld1_resp_mshr),
      .m_l1ld1_resp_data       (lsu_if.m_l1ld1_resp_data),
      .m_l1rp_req_valid        (lsu_if.m_l1rp_req_valid),
      .m_l1rp_req_addr         (lsu_if.m_l1rp_req_addr),
      .m_l1rp_req_kind         (lsu_if.m_l1rp_req_kind),
      .m_l1rp_req_mshr_valid   (lsu_if.m_l1rp_req_mshr_valid),
      .m_l1rp_req_mshr         (lsu_if.m_l1rp_req_mshr),
      .m_l1rp_resp_valid       (lsu_if.m_l1rp_resp_valid),
      .m_l1rp_resp_code        (lsu_if.m_l1rp_resp_code),
      .m_l1rp_resp_mshr        (lsu_if.m_l1rp_resp_mshr),
      .m_l1rp_resp_data        (lsu_if.m_l1rp_resp_data),
      .m_l1wr_req_valid        (lsu_if.m_l1wr_req_valid),
      .m_l1wr_req_line         (lsu_if.m_l1wr_req_line),
      .m_l1wr_req_data         (lsu_if.m_l1wr_req_data),
      .m_l1wr_req_mask         (lsu_if.m_l1wr_req_mask),
      .m_l1wr_req_ordered      (lsu_if.m_l1wr_req_ordered),
      .m_l1wr_req_unlock       (lsu_if.m_l1wr_req_unlock),
      .m_l1wr_req_uncached     (lsu_if.m_l1wr_req_uncached),
      .m_l1wr_resp_valid       (lsu_if.m_l1wr_resp_valid),
      .m_l1wr_resp_code        (lsu_if.m_l1wr_resp_code),
      .m_l1wr_resp_mshr        (lsu_if.m_l1wr_resp_mshr),
      .s_l1ev_inv_valid        (lsu_if.s_l1ev_inv_valid),
      .s_l1ev_inv_line         (lsu_if.s_l1ev_inv_line),
      .s_l1ev_fill_valid       (lsu_if.s_l1ev_fill_valid),
      .s_l1ev_fill_line        (lsu_if.s_l1ev_fill_line),
      .s_l1ev_fill_mshr        (lsu_if.s_l1ev_fill_mshr),
      .s_apb_psel              (lsu_if.s_apb_psel),
      .s_apb_penable           (lsu_if.s_apb_penable),
      .s_apb_pwrite            (lsu_if.s_apb_pwrite),
      .s_apb_paddr             (lsu_if.s_apb_paddr),
      .s_apb_pwdata            (lsu_if.s_apb_pwdata),
      .s_apb_prdata            (lsu_if.s_apb_prdata),
      .s_apb_pready            (lsu_if.s_apb_pready),
      .s_apb_pslverr           (lsu_if.s_apb_pslverr)
  );

  // --------------------------------------------------------------------------
  // Second hart
  // --------------------------------------------------------------------------
  tb_hart hart1 (
      .clk   (clk1),
      .lsu_if(lsu_if1)
  );

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    $display("test %s", test);
    lsu_if.rst = 1'b1;
    env = new(lsu_if);
    env.apb.drive_idle();
    if (nb_tb_mp_directed::owns(test)) begin
      hart1_on = 1'b1;
      nb_tb_mp_directed::start(lsu_if, lsu_if1, test);
    end else if (nb_tb_system::owns(test)) begin
      hart1_on = 1'b1;
      system   = new(lsu_if, lsu_if1);
      system.run(test);
    end else if (nb_tb_directed::owns(test)) nb_tb_directed::start(lsu_if, test);
    else env.run(test);
  end

  // Cycle watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

endmodule

`default_nettype wire
