// ============================================================================
// nb_lsu_replay_chk.sv : replay order, port sharing and squash rules
// ============================================================================

module nb_lsu_replay_chk #(
    parameter LQ_DEPTH = 96,
    parameter EPOCH_W  = 8,
    parameter LQ_PTR_W = 8,
    parameter SQ_PTR_W = 7
) (
    input logic                  clk,
    input logic                  rst,
    input logic [           1:0] filter,
    input logic [16*EPOCH_W-1:0] snoop_epochs,
    input logic [   EPOCH_W-1:0] fill_epoch,
    input logic [   EPOCH_W-1:0] rpl_epoch,
    input logic [  LQ_PTR_W-1:0] lq_head_ptr,
    input logic [  LQ_PTR_W-1:0] lq_tail_ptr,
    input logic [  SQ_PTR_W-1:0] sq_head_ptr,
    input logic [  LQ_PTR_W-1:0] chk_ptr,
    input logic [           3:0] win_valid,
    input logic [           3:0] win_done,
    input logic [           3:0] win_nocheck,
    input logic [           3:0] win_reord,
    input logic [           3:0] win_unres,
    input logic [           3:0] win_wrapped,
    input logic [           3:0] win_split,
    input logic [ 4*EPOCH_W-1:0] win_snoop0,
    input logic [ 4*EPOCH_W-1:0] win_snoop1,
    input logic [          15:0] win_bucket0,
    input logic [          15:0] win_bucket1,
    input logic [ 4*EPOCH_W-1:0] win_fill,
    input logic [ 4*EPOCH_W-1:0] win_rpl,
    input logic [  SQ_PTR_W-1:0] det_sq_pos,
    input logic                  m_rp_req_valid,
    input logic [          47:0] m_rp_req_addr,
    input logic [           1:0] m_rp_req_kind,
    input logic                  hop_rd_valid,
    input logic                  hop_rd_ready,
    input logic [          47:0] hop_rd_addr,
    input logic [           1:0] hop_rd_kind,
    input logic                  hop_late_valid,
    input logic [           7:0] hop_late_tag,
    input logic [          63:0] hop_late_data,
    input logic                  m_late_valid,
    input logic [           7:0] m_late_tag,
    input logic [          63:0] m_late_data,
    input logic                  m_squash_valid,
    input logic [           7:0] m_squash_tag,
    input logic                  train_valid,
    input logic                  rpl_issue,
    input logic                  resp_hit,
    input logic [           2:0] pass_count
);

    localparam IDX_W = LQ_PTR_W - 1;

    // ========================================================================
    // Reference helpers
    // ========================================================================
    function automatic int depth_of(logic [LQ_PTR_W-1:0] ptr, logic [LQ_PTR_W-1:0] base);
        int p = ptr[LQ_PTR_W-1] ? int'(ptr[IDX_W-1:0]) + LQ_DEPTH : int'(ptr[IDX_W-1:0]);
        int q = base[LQ_PTR_W-1] ? int'(base[IDX_W-1:0]) + LQ_DEPTH : int'(base[IDX_W-1:0]);
        return (p - q + 2 * LQ_DEPTH) % (2 * LQ_DEPTH);
    endfunction

    // Replay need of the first window entry, from the filter table
    function automatic logic first_needs_replay();
        logic [EPOCH_W-1:0] cur0 = snoop_epochs[win_bucket0[3:0]*EPOCH_W+:EPOCH_W];
        logic [EPOCH_W-1:0] cur1 = snoop_epochs[win_bucket1[3:0]*EPOCH_W+:EPOCH_W];
        logic reordered = win_reord[0] || win_wrapped[0] || (win_rpl[EPOCH_W-1:0] != rpl_epoch);
        logic snooped = win_wrapped[0] || (win_snoop0[EPOCH_W-1:0] != cur0) ||
                        (win_split[0] && (win_snoop1[EPOCH_W-1:0] != cur1));
        logic filled = win_wrapped[0] || (win_fill[EPOCH_W-1:0] != fill_epoch);
        case (filter)
            2'd3:    return 1'b1;
            2'd2:    return reordered || win_unres[0];
            2'd1:    return win_unres[0] || (reordered && filled);
            default: return win_unres[0] || (reordered && snooped);
        endcase
    endfunction

    logic first_need;

    always_comb first_need = first_needs_replay();

    // Replay and data seen for the entry at the pointer
    logic [LQ_PTR_W-1:0] chk_prev;
    logic                replay_seen;
    logic                data_seen;

    always_ff @(posedge clk) begin
        if (rst) begin
            chk_prev    <= '0;
            replay_seen <= 1'b0;
            data_seen   <= 1'b0;
        end else begin
            chk_prev <= chk_ptr;
            if (chk_ptr != chk_prev) begin
                replay_seen <= rpl_issue;
                data_seen   <= 1'b0;
            end else begin
                replay_seen <= replay_seen || rpl_issue;
                data_seen   <= data_seen || resp_hit;
            end
        end
    end

    // ========================================================================
    // In-order check
    // ========================================================================
    a_chk_in_queue :
    assert property (@(posedge clk) disable iff (rst) depth_of(
        chk_ptr, lq_head_ptr
    ) <= depth_of(
        lq_tail_ptr, lq_head_ptr
    ));
    a_no_pass_unreplayed :
    assert property (@(posedge clk) disable iff (rst)
        (pass_count != 3'd0) && win_valid[0] && !win_nocheck[0] && first_need |->
        (chk_ptr == chk_prev) && replay_seen && data_seen);
    a_pass_done_only :
    assert property (@(posedge clk) disable iff (rst)
        (pass_count != 3'd0) |-> win_valid[0] && win_done[0]);

    // ========================================================================
    // Replay port
    // ========================================================================
    a_older_stores_gone :
    assert property (@(posedge clk) disable iff (rst) rpl_issue |-> sq_head_ptr == det_sq_pos);
    a_one_request :
    assert property (@(posedge clk) disable iff (rst) !(rpl_issue && hop_rd_valid));
    a_hop_first :
    assert property (@(posedge clk) disable iff (rst)
        hop_rd_valid && hop_rd_ready |->
        m_rp_req_valid && (m_rp_req_addr == hop_rd_addr) && (m_rp_req_kind == hop_rd_kind));
    a_own_kind :
    assert property (@(posedge clk) disable iff (rst)
        rpl_issue |-> m_rp_req_valid && (m_rp_req_kind == 2'd0));
    a_ready_low_in_reset :
    assert property (@(posedge clk) $past(rst) |-> !hop_rd_ready);

    // ========================================================================
    // Late result and squash
    // ========================================================================
    a_squash_with_late :
    assert property (@(posedge clk) disable iff (rst)
        m_squash_valid |-> m_late_valid && (m_late_tag == m_squash_tag) && !hop_late_valid);
    a_hop_late_first :
    assert property (@(posedge clk) disable iff (rst)
        hop_late_valid |-> m_late_valid && (m_late_tag == hop_late_tag) && (m_late_data == hop_late_data));
    a_train_on_squash :
    assert property (@(posedge clk) disable iff (rst) train_valid |-> m_squash_valid);
    a_squash_passes_next :
    assert property (@(posedge clk) disable iff (rst) m_squash_valid |-> (pass_count == 3'd1));
    a_outputs_known :
    assert property (@(posedge clk) disable iff (rst) !$isunknown(
        {m_rp_req_valid, m_late_valid, m_squash_valid, train_valid, chk_ptr, pass_count}
    ));

endmodule

bind nb_lsu_replay nb_lsu_replay_chk #(
    .LQ_DEPTH(LQ_DEPTH),
    .EPOCH_W (EPOCH_W),
    .LQ_PTR_W(LQ_PTR_W),
    .SQ_PTR_W(SQ_PTR_W)
) u_replay_chk (
    .clk           (clk),
    .rst           (rst),
    .filter        (filter),
    .snoop_epochs  (snoop_epochs),
    .fill_epoch    (fill_epoch),
    .rpl_epoch     (rpl_epoch),
    .lq_head_ptr   (lq_head_ptr),
    .lq_tail_ptr   (lq_tail_ptr),
    .sq_head_ptr   (sq_head_ptr),
    .chk_ptr       (chk_ptr),
    .win_valid     (win_valid),
    .win_done      (win_done),
    .win_nocheck   (win_nocheck),
    .win_reord     (win_reord),
    .win_unres     (win_unres),
    .win_wrapped   (win_wrapped),
    .win_split     (win_split),
    .win_snoop0    (win_snoop0),
    .win_snoop1    (win_snoop1),
    .win_bucket0   (win_bucket0),
    .win_bucket1   (win_bucket1),
    .win_fill      (win_fill),
    .win_rpl       (win_rpl),
    .det_sq_pos    (det_sq_pos),
    .m_rp_req_valid(m_rp_req_valid),
    .m_rp_req_addr (m_rp_req_addr),
    .m_rp_req_kind (m_rp_req_kind),
    .hop_rd_valid  (hop_rd_valid),
    .hop_rd_ready  (hop_rd_ready),
    .hop_rd_addr   (hop_rd_addr),
    .hop_rd_kind   (hop_rd_kind),
    .hop_late_valid(hop_late_valid),
    .hop_late_tag  (hop_late_tag),
    .hop_late_data (hop_late_data),
    .m_late_valid  (m_late_valid),
    .m_late_tag    (m_late_tag),
    .m_late_data   (m_late_data),
    .m_squash_valid(m_squash_valid),
    .m_squash_tag  (m_squash_tag),
    .train_valid   (train_valid),
    .rpl_issue     (rpl_issue),
    .resp_hit      (resp_hit),
    .pass_count    (pass_count)
);
