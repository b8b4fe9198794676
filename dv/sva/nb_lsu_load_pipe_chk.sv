// ============================================================================
// nb_lsu_load_pipe_chk.sv : load pipe bound checker
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_pipe_chk #(
    parameter TAG_W  = `NB_TAG_W,
    parameter WAKE_W = `NB_WAKE_W,
    parameter BND_W  = 7
) (
    input logic              clk,
    input logic              rst,
    input logic              s_ld_valid,
    input logic              s_ld_ready,
    input logic              rei_valid,
    input logic              rei_accept,
    input logic              m_ld_wake_valid,
    input logic [ TAG_W-1:0] m_ld_wake_tag,
    input logic              m_ld_wb_valid,
    input logic [ TAG_W-1:0] m_ld_wb_tag,
    input logic              m_ld_wb_fault,
    input logic              m_ld_cancel,
    input logic              m_tlb_req_valid,
    input logic              m_l1_req_valid,
    input logic              m_l1_tag_kill,
    input logic              srch_valid,
    input logic              sbs_valid,
    input logic              m_tlb_resp_hit,
    input logic              wr_valid,
    input logic              wr_done,
    input logic              wr_fault,
    input logic [WAKE_W-1:0] wr_wake,
    input logic              wr_split,
    input logic              wr_unres,
    input logic [ BND_W-1:0] wr_bound,
    input logic              wr_gran1_en,
    input logic              fault_valid,
    input logic              cnt_fwd_sq,
    input logic              cnt_fwd_sb,
    input logic              l1_vld_reg,
    input logic              l1_first,
    input logic              issue_take,
    input logic              rei_take
);

    default clocking cb @(posedge clk);
    endclocking

    // ========================================================================
    // Reset
    // ========================================================================
    a_idle_in_reset :
    assert property (rst |-> !(s_ld_ready || rei_accept || m_ld_wake_valid || m_ld_wb_valid ||
                               m_ld_cancel || m_tlb_req_valid || m_l1_req_valid ||
                               srch_valid || sbs_valid || wr_valid || fault_valid ||
                               cnt_fwd_sq || cnt_fwd_sb));

    a_not_ready_after_reset :
    assert property ($fell(rst) |-> !s_ld_ready);

    // ========================================================================
    // Issue
    // ========================================================================
    // the L1 slot is filled only by an accepted issue, re-issue or second half
    a_l1_source :
    assert property (disable iff (rst) !(issue_take || rei_take || l1_first) |=> !l1_vld_reg);

    a_one_source :
    assert property (disable iff (rst)
        !(issue_take && rei_take) && !(issue_take && l1_first) && !(rei_take && l1_first));

    a_ready_low_on_reissue :
    assert property (disable iff (rst) rei_valid |-> !s_ld_ready);

    a_no_reissue_on_second_half :
    assert property (disable iff (rst) l1_first |-> !rei_accept && !s_ld_ready);

    // ========================================================================
    // Results
    // ========================================================================
    a_wake_then_result :
    assert property (disable iff (rst)
        m_ld_wake_valid |-> ##2 ((m_ld_wb_valid ^ m_ld_cancel) &&
                                 (m_ld_wb_tag == $past(
        m_ld_wake_tag, 2
    ))));

    a_wb_or_cancel :
    assert property (!(m_ld_wb_valid && m_ld_cancel));

    a_entry_write_has_result :
    assert property (disable iff (rst) wr_valid |-> (m_ld_wb_valid || m_ld_cancel));

    a_wb_matches_entry :
    assert property (disable iff (rst) m_ld_wb_valid |-> wr_valid && wr_done);

    a_fault_reported :
    assert property (disable iff (rst) m_ld_wb_valid && m_ld_wb_fault |-> fault_valid && wr_fault);

    a_park_has_cause :
    assert property (disable iff (rst) wr_valid && !wr_done |-> wr_wake != `NB_WAKE_NONE);

    a_done_has_no_cause :
    assert property (disable iff (rst) wr_valid && wr_done |-> wr_wake == `NB_WAKE_NONE);

    // ========================================================================
    // Address check fields
    // ========================================================================
    a_bound_only_when_flagged :
    assert property (disable iff (rst) wr_valid && !wr_unres |-> wr_bound == '0);

    a_split_has_two_granules :
    assert property (disable iff (rst) wr_valid && wr_split |-> wr_gran1_en);

    // ========================================================================
    // Memory requests
    // ========================================================================
    a_kill_follows_request :
    assert property (disable iff (rst) m_l1_tag_kill |-> $past(m_l1_req_valid));

    a_search_after_translation :
    assert property (disable iff (rst) srch_valid |-> m_tlb_resp_hit);

    a_requests_paired :
    assert property (m_l1_req_valid == m_tlb_req_valid);

endmodule

bind nb_lsu_load_pipe nb_lsu_load_pipe_chk #(
    .BND_W(SQ_PTR_W)
) u_load_pipe_chk (
    .clk            (clk),
    .rst            (rst),
    .s_ld_valid     (s_ld_valid),
    .s_ld_ready     (s_ld_ready),
    .rei_valid      (rei_valid),
    .rei_accept     (rei_accept),
    .m_ld_wake_valid(m_ld_wake_valid),
    .m_ld_wake_tag  (m_ld_wake_tag),
    .m_ld_wb_valid  (m_ld_wb_valid),
    .m_ld_wb_tag    (m_ld_wb_tag),
    .m_ld_wb_fault  (m_ld_wb_fault),
    .m_ld_cancel    (m_ld_cancel),
    .m_tlb_req_valid(m_tlb_req_valid),
    .m_l1_req_valid (m_l1_req_valid),
    .m_l1_tag_kill  (m_l1_tag_kill),
    .srch_valid     (srch_valid),
    .sbs_valid      (sbs_valid),
    .m_tlb_resp_hit (m_tlb_resp_hit),
    .wr_valid       (wr_valid),
    .wr_done        (wr_done),
    .wr_fault       (wr_fault),
    .wr_wake        (wr_wake),
    .wr_split       (wr_split),
    .wr_unres       (wr_unres),
    .wr_bound       (wr_bound),
    .wr_gran1_en    (wr_gran1_en),
    .fault_valid    (fault_valid),
    .cnt_fwd_sq     (cnt_fwd_sq),
    .cnt_fwd_sb     (cnt_fwd_sb),
    .l1_vld_reg     (u_addr.l1_vld_reg),
    .l1_first       (u_addr.l1_first),
    .issue_take     (u_addr.issue_take),
    .rei_take       (u_addr.rei_take)
);
