// ============================================================================
// nb_lsu_queue_ctrl_chk.sv : queue control invariants
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_queue_ctrl_chk #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input logic                 clk,
    input logic                 rst,
    input logic [          3:0] s_alloc_valid,
    input logic [          2:0] s_alloc_lq_free,
    input logic [          2:0] s_alloc_sq_free,
    input logic [          3:0] lq_alloc_valid,
    input logic [          3:0] sq_alloc_valid,
    input logic [          3:0] s_commit_valid,
    input logic [          2:0] lq_commit_n,
    input logic [          2:0] sq_commit_n,
    input logic                 flush_valid,
    input logic                 recover,
    input logic [`NB_TAG_W-1:0] flush_tag,
    input logic [`NB_TAG_W-1:0] head_tag,
    input logic [   LQ_IDX_W:0] lq_flush_keep,
    input logic [   SQ_IDX_W:0] sq_flush_keep,
    input logic                 sq_drain,
    input logic [ LQ_PTR_W-1:0] lq_head_ptr,
    input logic [ LQ_PTR_W-1:0] lq_tail_ptr,
    input logic [ SQ_PTR_W-1:0] sq_head_ptr,
    input logic [ SQ_PTR_W-1:0] sq_cmt_ptr,
    input logic [ SQ_PTR_W-1:0] sq_tail_ptr,
    input logic [          2:0] m_cready_lq,
    input logic [          2:0] m_cready_sq
);

    // ========================================================================
    // Occupancy
    // ========================================================================
    function automatic int unsigned distance(input int unsigned head, input int unsigned tail,
                                             input int unsigned idx_w, input int unsigned depth);
        int unsigned head_idx = head & ((1 << idx_w) - 1);
        int unsigned tail_idx = tail & ((1 << idx_w) - 1);
        if ((head >> idx_w) == (tail >> idx_w)) return tail_idx - head_idx;
        return depth + tail_idx - head_idx;
    endfunction

    int unsigned lq_used;
    int unsigned sq_used;
    int unsigned sq_committed;

    always_comb begin
        lq_used      = distance(lq_head_ptr, lq_tail_ptr, LQ_IDX_W, LQ_DEPTH);
        sq_used      = distance(sq_head_ptr, sq_tail_ptr, SQ_IDX_W, SQ_DEPTH);
        sq_committed = distance(sq_head_ptr, sq_cmt_ptr, SQ_IDX_W, SQ_DEPTH);
    end

    // ========================================================================
    // Pointers
    // ========================================================================
    a_lq_head_range :
    assert property (@(posedge clk) disable iff (rst) lq_head_ptr[LQ_IDX_W-1:0] < LQ_DEPTH);
    a_lq_tail_range :
    assert property (@(posedge clk) disable iff (rst) lq_tail_ptr[LQ_IDX_W-1:0] < LQ_DEPTH);
    a_sq_head_range :
    assert property (@(posedge clk) disable iff (rst) sq_head_ptr[SQ_IDX_W-1:0] < SQ_DEPTH);
    a_sq_cmt_range :
    assert property (@(posedge clk) disable iff (rst) sq_cmt_ptr[SQ_IDX_W-1:0] < SQ_DEPTH);
    a_sq_tail_range :
    assert property (@(posedge clk) disable iff (rst) sq_tail_ptr[SQ_IDX_W-1:0] < SQ_DEPTH);

    a_lq_used :
    assert property (@(posedge clk) disable iff (rst) lq_used <= LQ_DEPTH);
    a_sq_used :
    assert property (@(posedge clk) disable iff (rst) sq_used <= SQ_DEPTH);
    a_sq_cmt_inside :
    assert property (@(posedge clk) disable iff (rst) sq_committed <= sq_used);

    // ========================================================================
    // Free counts and allocation
    // ========================================================================
    a_lq_free_room :
    assert property (@(posedge clk) disable iff (rst)
        s_alloc_lq_free <= 4 && s_alloc_lq_free <= LQ_DEPTH - lq_used);
    a_sq_free_room :
    assert property (@(posedge clk) disable iff (rst)
        s_alloc_sq_free <= 4 && s_alloc_sq_free <= SQ_DEPTH - sq_used);

    a_alloc_no_holes :
    assert property (@(posedge clk) disable iff (rst)
        !s_alloc_valid[0] |-> (s_alloc_valid == 4'b0000));
    a_alloc_in_order :
    assert property (@(posedge clk) disable iff (rst)
        (s_alloc_valid == 4'b0000) || (s_alloc_valid == 4'b0001) ||
        (s_alloc_valid == 4'b0011) || (s_alloc_valid == 4'b0111) ||
        (s_alloc_valid == 4'b1111));
    a_lq_alloc_in_free :
    assert property (@(posedge clk) disable iff (rst) $countones(
        lq_alloc_valid
    ) <= s_alloc_lq_free);
    a_sq_alloc_in_free :
    assert property (@(posedge clk) disable iff (rst) $countones(
        sq_alloc_valid
    ) <= s_alloc_sq_free);
    a_no_alloc_in_flush :
    assert property (@(posedge clk)
        (flush_valid || rst) |-> (lq_alloc_valid == 4'b0000) && (sq_alloc_valid == 4'b0000));

    a_free_zero_after_flush :
    assert property (@(posedge clk) disable iff (rst)
        flush_valid |=> (s_alloc_lq_free == 3'd0) && (s_alloc_sq_free == 3'd0));
    a_free_zero_in_reset :
    assert property (@(posedge clk)
        rst |-> (s_alloc_lq_free == 3'd0) && (s_alloc_sq_free == 3'd0) &&
                (m_cready_lq == 3'd0) && (m_cready_sq == 3'd0));

    // ========================================================================
    // Commit
    // ========================================================================
    a_commit_in_order :
    assert property (@(posedge clk) disable iff (rst)
        (s_commit_valid == 4'b0000) || (s_commit_valid == 4'b0001) ||
        (s_commit_valid == 4'b0011) || (s_commit_valid == 4'b0111) ||
        (s_commit_valid == 4'b1111));
    a_lq_commit_ready :
    assert property (@(posedge clk) disable iff (rst) lq_commit_n <= m_cready_lq);
    a_sq_commit_ready :
    assert property (@(posedge clk) disable iff (rst) sq_commit_n <= m_cready_sq);
    a_commit_matched :
    assert property (@(posedge clk) disable iff (rst) lq_commit_n + sq_commit_n >= $countones(
        s_commit_valid
    ));
    a_cready_zero_after_flush :
    assert property (@(posedge clk) disable iff (rst)
        flush_valid |=> (m_cready_lq == 3'd0) && (m_cready_sq == 3'd0));
    // counts cover only entries still held, also once the tails move back
    a_lq_cready_held :
    assert property (@(posedge clk) disable iff (rst) m_cready_lq <= lq_used);
    a_sq_cready_held :
    assert property (@(posedge clk) disable iff (rst) m_cready_sq <= sq_used - sq_committed);

    a_drain_committed :
    assert property (@(posedge clk) disable iff (rst) sq_drain |-> (sq_committed != 0));

    // ========================================================================
    // Flush
    // ========================================================================
    a_flush_not_head :
    assert property (@(posedge clk) disable iff (rst) flush_valid |-> (flush_tag != head_tag));
    // kept entries are counted in the cycle after the flush, inside the old tail
    a_lq_keep_range :
    assert property (@(posedge clk) disable iff (rst)
        recover |-> (lq_flush_keep <= lq_used) && (lq_commit_n == 3'd0));
    a_sq_keep_range :
    assert property (@(posedge clk) disable iff (rst)
        recover |-> (sq_flush_keep >= sq_committed) && (sq_flush_keep <= sq_used) &&
                    (sq_commit_n == 3'd0));

endmodule

bind nb_lsu_queue_ctrl nb_lsu_queue_ctrl_chk #(
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
) u_queue_ctrl_chk (
    .clk            (clk),
    .rst            (rst),
    .s_alloc_valid  (s_alloc_valid),
    .s_alloc_lq_free(s_alloc_lq_free),
    .s_alloc_sq_free(s_alloc_sq_free),
    .lq_alloc_valid (lq_alloc_valid),
    .sq_alloc_valid (sq_alloc_valid),
    .s_commit_valid (s_commit_valid),
    .lq_commit_n    (lq_commit_n),
    .sq_commit_n    (sq_commit_n),
    .flush_valid    (flush_valid),
    .recover        (recover_reg),
    .flush_tag      (flush_tag),
    .head_tag       (head_tag),
    .lq_flush_keep  (lq_flush_keep),
    .sq_flush_keep  (sq_flush_keep),
    .sq_drain       (sq_drain),
    .lq_head_ptr    (lq_head_ptr),
    .lq_tail_ptr    (lq_tail_ptr),
    .sq_head_ptr    (sq_head_ptr),
    .sq_cmt_ptr     (sq_cmt_ptr),
    .sq_tail_ptr    (sq_tail_ptr),
    .m_cready_lq    (m_cready_lq),
    .m_cready_sq    (m_cready_sq)
);
