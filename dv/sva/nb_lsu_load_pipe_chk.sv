// ============================================================================
// nb_lsu_load_pipe_chk.sv : load pipe bound checker
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_pipe_chk #(
    parameter TAG_W  = `NB_TAG_W,
    parameter WAKE_W = `NB_WAKE_W,
    parameter BND_W  = 7,
    parameter IDX_W  = 7
) (
    input logic              clk,
    input logic              rst,
    input logic              s_ld_valid,
    input logic              s_ld_ready,
    input logic [ TAG_W-1:0] s_ld_tag,
    input logic [ IDX_W-1:0] s_ld_lq_idx,
    input logic [      63:0] s_ld_base,
    input logic [      63:0] s_ld_offset,
    input logic [       1:0] l0_size,
    input logic [       2:0] l0_op,
    input logic              rei_valid,
    input logic              rei_accept,
    input logic [ TAG_W-1:0] rei_tag,
    input logic [ IDX_W-1:0] rei_idx,
    input logic [      63:0] rei_va,
    input logic [       1:0] rei_size,
    input logic [       2:0] rei_op,
    input logic              flush_valid,
    input logic [ TAG_W-1:0] flush_tag,
    input logic [ TAG_W-1:0] head_tag,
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
    input logic              srch_unres,
    input logic [ BND_W-1:0] srch_bound,
    input logic              sbs_valid,
    input logic              m_tlb_resp_hit,
    input logic              wr_valid,
    input logic [ IDX_W-1:0] wr_idx,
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
    // Split merge of the unresolved flag and bound
    // ========================================================================
    // Loads are followed by the issue timing alone. A flush removes a load in
    // any cycle in which its age is at least the flush age.
    function automatic logic killed(input logic [TAG_W-1:0] tag);
        return flush_valid && (TAG_W'(tag - head_tag) >= TAG_W'(flush_tag - head_tag));
    endfunction

    logic             take;
    logic [TAG_W-1:0] take_tag;
    logic [IDX_W-1:0] take_idx;
    logic [      5:0] take_off;
    logic [      1:0] take_size;
    logic             take_lr;
    logic             take_split;
    logic [     63:0] issue_va;

    assign issue_va   = s_ld_base + s_ld_offset;
    assign take       = issue_take || rei_take;
    assign take_tag   = rei_take ? rei_tag : s_ld_tag;
    assign take_idx   = rei_take ? rei_idx : s_ld_lq_idx;
    assign take_off   = rei_take ? rei_va[5:0] : issue_va[5:0];
    assign take_size  = rei_take ? rei_size : l0_size;
    assign take_lr    = rei_take ? (rei_op == `NB_OP_LR) : (l0_op == `NB_OP_LR);

    // an LR that crosses a line is misaligned and faults in one pass
    assign take_split = !take_lr && (({2'b00, take_off} + (8'd1 << take_size)) > 8'd64);

    logic             st1_valid;
    logic [TAG_W-1:0] st1_tag;
    logic [IDX_W-1:0] st1_idx;
    logic             st1_split;
    logic             st2_valid;
    logic [TAG_W-1:0] st2_tag;
    logic [IDX_W-1:0] st2_idx;
    logic             st2_split;
    logic             st3_valid;
    logic [TAG_W-1:0] st3_tag;
    logic [IDX_W-1:0] st3_idx;
    logic             st3_split;
    logic             st4_valid;
    logic [TAG_W-1:0] st4_tag;
    logic [IDX_W-1:0] st4_idx;

    always_ff @(posedge clk) begin
        if (rst) begin
            st1_valid <= 1'b0;
            st2_valid <= 1'b0;
            st3_valid <= 1'b0;
            st4_valid <= 1'b0;
        end else begin
            st1_valid <= take && !killed(take_tag);
            st2_valid <= st1_valid && !killed(st1_tag);
            st3_valid <= st2_valid && !killed(st2_tag);
            st4_valid <= st3_valid && st3_split && !killed(st3_tag);
        end
        st1_tag   <= take_tag;
        st1_idx   <= take_idx;
        st1_split <= take_split;
        st2_tag   <= st1_tag;
        st2_idx   <= st1_idx;
        st2_split <= st1_split;
        st3_tag   <= st2_tag;
        st3_idx   <= st2_idx;
        st3_split <= st2_split;
        st4_tag   <= st3_tag;
        st4_idx   <= st3_idx;
    end

    // A half without the flag has no bound. Both halves count back from the
    // load's own SQ position, so the larger bound is the older store.
    logic             write_single;
    logic             write_split;
    logic [BND_W-1:0] half_bound;

    assign write_single = st3_valid && !st3_split && !killed(st3_tag);
    assign write_split  = st4_valid && !killed(st4_tag);
    assign half_bound   = srch_unres ? srch_bound : '0;

    a_merge_write :
    assert property (disable iff (rst) wr_valid == (write_single || write_split));

    a_merge_one_write :
    assert property (disable iff (rst) !(write_single && write_split));

    a_merge_single :
    assert property (disable iff (rst)
        write_single |-> (wr_idx == st3_idx) && !wr_split && (wr_unres == srch_unres) &&
                         (wr_bound == half_bound));

    a_merge_split_flag :
    assert property (disable iff (rst)
        write_split |-> (wr_idx == st4_idx) && wr_split &&
                        (wr_unres == ($past(srch_unres) || srch_unres)));

    a_merge_split_bound :
    assert property (disable iff (rst)
        write_split |-> wr_bound == (($past(half_bound) > half_bound) ? $past(half_bound) :
                                                                        half_bound));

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
    .BND_W(SQ_PTR_W),
    .IDX_W(LQ_IDX_W)
) u_load_pipe_chk (
    .clk            (clk),
    .rst            (rst),
    .s_ld_valid     (s_ld_valid),
    .s_ld_ready     (s_ld_ready),
    .s_ld_tag       (s_ld_tag),
    .s_ld_lq_idx    (s_ld_lq_idx),
    .s_ld_base      (s_ld_base),
    .s_ld_offset    (s_ld_offset),
    .l0_size        (l0_size),
    .l0_op          (l0_op),
    .rei_valid      (rei_valid),
    .rei_accept     (rei_accept),
    .rei_tag        (rei_tag),
    .rei_idx        (rei_idx),
    .rei_va         (rei_va),
    .rei_size       (rei_size),
    .rei_op         (rei_op),
    .flush_valid    (flush_valid),
    .flush_tag      (flush_tag),
    .head_tag       (head_tag),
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
    .srch_unres     (srch_unres),
    .srch_bound     (srch_bound),
    .sbs_valid      (sbs_valid),
    .m_tlb_resp_hit (m_tlb_resp_hit),
    .wr_valid       (wr_valid),
    .wr_idx         (wr_idx),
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
