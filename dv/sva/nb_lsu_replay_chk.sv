// ============================================================================
// nb_lsu_replay_chk.sv : replay order, port sharing and squash rules
// ============================================================================

module nb_lsu_replay_chk #(
    parameter LQ_DEPTH = 96,
    parameter LQ_PTR_W = 8,
    parameter EPOCH_W  = 8
) (
    input logic                clk,
    input logic                rst,
    input logic                achk_en,
    input logic [         3:0] win_unres,
    input logic [         3:0] win_nocheck,
    input logic [         3:0] entry_ready,
    input logic [         3:0] entry_pass,
    input logic [         3:0] chk_valid,
    input logic                r0_load,
    input logic [         2:0] cnt_check_saved,
    input logic [LQ_PTR_W-1:0] lq_head_ptr,
    input logic [LQ_PTR_W-1:0] lq_tail_ptr,
    input logic [LQ_PTR_W-1:0] rpl_ptr,
    input logic [LQ_PTR_W-1:0] win_ptr,
    input logic [LQ_PTR_W-1:0] chk_ptr,
    input logic [         2:0] commit_n,
    input logic [         2:0] ready_n,
    input logic                flush_valid,
    input logic [         7:0] flush_tag,
    input logic [         7:0] head_tag,
    input logic [ EPOCH_W-1:0] fill_epoch,
    input logic                m_rp_req_valid,
    input logic [        47:0] m_rp_req_addr,
    input logic [         1:0] m_rp_req_kind,
    input logic                hop_rd_valid,
    input logic                hop_rd_ready,
    input logic [        47:0] hop_rd_addr,
    input logic [         1:0] hop_rd_kind,
    input logic                m_rp_resp_valid,
    input logic [         1:0] m_rp_resp_code,
    input logic                hop_late_valid,
    input logic [         7:0] hop_late_tag,
    input logic [        63:0] hop_late_data,
    input logic                m_late_valid,
    input logic [         7:0] m_late_tag,
    input logic [        63:0] m_late_data,
    input logic                m_squash_valid,
    input logic [         7:0] m_squash_tag,
    input logic                train_valid,
    input logic                rpl_issue,
    input logic                busy,
    input logic                kill,
    input logic                s3_mismatch,
    input logic                late_valid_reg,
    input logic                late_removed,
    input logic                wait_flush_reg,
    input logic [         1:0] hold_reg,
    input logic [         2:0] pass_count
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

    int chk_depth;
    int rpl_depth;
    int tail_depth;
    int ready_exp;

    always_comb begin
        chk_depth  = depth_of(chk_ptr, lq_head_ptr);
        rpl_depth  = depth_of(rpl_ptr, lq_head_ptr);
        tail_depth = depth_of(lq_tail_ptr, lq_head_ptr);
        ready_exp  = (chk_depth > int'(commit_n)) ? chk_depth - int'(commit_n) : 0;
        if (ready_exp > 4) ready_exp = 4;
    end

    // ========================================================================
    // Pointers and pass count
    // ========================================================================
    a_ptr_order :
    assert property (@(posedge clk) disable iff (rst) (chk_depth <= rpl_depth) && (rpl_depth <= tail_depth));
    a_ready_count :
    assert property (@(posedge clk) disable iff (rst) int'(ready_n) == ready_exp);
    a_one_pass_in_flight :
    assert property (@(posedge clk) disable iff (rst) busy |-> pass_count <= 3'd1);
    a_no_pass_while_held :
    assert property (@(posedge clk) disable iff (rst) (wait_flush_reg || (hold_reg != 2'b00)) |-> pass_count == 3'd0);
    a_kill_rewinds :
    assert property (@(posedge clk) disable iff (rst) kill && !flush_valid |=> rpl_ptr == chk_ptr);

    // the window is read at win_ptr, so nothing may be taken from it while
    // the read pointer is pulled back to the tail
    a_window_unused_when_pulled_back :
    assert property (@(posedge clk) disable iff (rst)
        (win_ptr != rpl_ptr) |-> (entry_ready == 4'b0000) && !r0_load);

    // ========================================================================
    // Address check
    // ========================================================================
    // with the check on, a flagged load is passed or selected only with its
    // table lookup done
    a_pass_after_check :
    assert property (@(posedge clk) disable iff (rst)
        achk_en |-> ((entry_pass & win_unres & ~win_nocheck & ~chk_valid) == 4'b0000));
    a_select_after_check :
    assert property (@(posedge clk) disable iff (rst)
        achk_en && r0_load && win_unres[0] && !win_nocheck[0] |-> chk_valid[0]);
    a_saved_with_pass :
    assert property (@(posedge clk) disable iff (rst) cnt_check_saved <= pass_count);

    // ========================================================================
    // Replay port
    // ========================================================================
    a_one_request :
    assert property (@(posedge clk) disable iff (rst) !(rpl_issue && hop_rd_valid));
    a_hop_first :
    assert property (@(posedge clk) disable iff (rst)
        hop_rd_valid && hop_rd_ready |->
        m_rp_req_valid && (m_rp_req_addr == hop_rd_addr) && (m_rp_req_kind == hop_rd_kind));
    a_own_kind :
    assert property (@(posedge clk) disable iff (rst) rpl_issue |-> m_rp_req_valid && (m_rp_req_kind == 2'd0));
    a_no_read_held :
    assert property (@(posedge clk) disable iff (rst) (late_valid_reg || wait_flush_reg) |-> !busy);
    a_ready_low_in_reset :
    assert property (@(posedge clk) $past(rst) |-> !hop_rd_ready);

    // An uncached read answered hit brings data in without a fill, so it
    // must move the fill epoch like one
    logic [1:0] io_read_sent;
    logic       io_hit;

    always_ff @(posedge clk) begin
        if (rst) begin
            io_read_sent <= 2'b00;
        end else begin
            io_read_sent <= {io_read_sent[0], hop_rd_valid && hop_rd_ready && (hop_rd_kind == 2'd1)};
        end
    end

    assign io_hit = io_read_sent[1] && m_rp_resp_valid && (m_rp_resp_code == 2'd0);

    a_io_hit_counts_as_fill :
    assert property (@(posedge clk) disable iff (rst) io_hit |=> fill_epoch != $past(fill_epoch));

    // ========================================================================
    // Late result and squash
    // ========================================================================
    a_squash_in_time :
    assert property (@(posedge clk) disable iff (rst) s3_mismatch |=> m_squash_valid || hop_late_valid || late_removed);
    a_squash_with_late :
    assert property (@(posedge clk) disable iff (rst)
        m_squash_valid |-> m_late_valid && (m_late_tag == m_squash_tag) && !hop_late_valid);
    a_squash_not_removed :
    assert property (@(posedge clk) disable iff (rst) m_squash_valid |-> !late_removed);
    a_hop_late_first :
    assert property (@(posedge clk) disable iff (rst)
        hop_late_valid |-> m_late_valid && (m_late_tag == hop_late_tag) && (m_late_data == hop_late_data));
    a_train_on_squash :
    assert property (@(posedge clk) disable iff (rst) train_valid |-> m_squash_valid);
    a_squash_passes_next :
    assert property (@(posedge clk) disable iff (rst) m_squash_valid |-> (pass_count == 3'd1));

    // After a squash nothing is read or passed until a flush removes every
    // younger entry or none is left. A younger branch flush keeps the hold.
    logic       squash_hold;
    logic [7:0] squash_next_tag;

    always_ff @(posedge clk) begin
        if (rst) begin
            squash_hold <= 1'b0;
        end else if (squash_hold) begin
            if ((flush_valid && (8'(flush_tag - head_tag) <= 8'(squash_next_tag - head_tag))) ||
                (lq_tail_ptr == chk_ptr)) begin
                squash_hold <= 1'b0;
            end
        end else if (m_squash_valid) begin
            squash_hold     <= 1'b1;
            squash_next_tag <= m_squash_tag + 8'd1;
        end
    end

    a_squash_hold :
    assert property (@(posedge clk) disable iff (rst) squash_hold |-> !rpl_issue && (pass_count == 3'd0));

    a_outputs_known :
    assert property (@(posedge clk) disable iff (rst) !$isunknown(
        {m_rp_req_valid, m_late_valid, m_squash_valid, train_valid, rpl_ptr, chk_ptr, pass_count, ready_n}
    ));

endmodule

bind nb_lsu_replay nb_lsu_replay_chk #(
    .LQ_DEPTH(LQ_DEPTH),
    .LQ_PTR_W(LQ_PTR_W),
    .EPOCH_W (EPOCH_W)
) u_replay_chk (
    .clk            (clk),
    .rst            (rst),
    .achk_en        (achk_en),
    .win_unres      (win_unres),
    .win_nocheck    (win_nocheck),
    .entry_ready    (entry_ready),
    .entry_pass     (entry_pass),
    .chk_valid      (chk_valid),
    .r0_load        (r0_load),
    .cnt_check_saved(cnt_check_saved),
    .lq_head_ptr    (lq_head_ptr),
    .lq_tail_ptr    (lq_tail_ptr),
    .rpl_ptr        (rpl_ptr),
    .win_ptr        (win_ptr),
    .chk_ptr        (chk_ptr),
    .commit_n       (commit_n),
    .ready_n        (ready_n),
    .flush_valid    (flush_valid),
    .flush_tag      (flush_tag),
    .head_tag       (head_tag),
    .fill_epoch     (fill_epoch),
    .m_rp_req_valid (m_rp_req_valid),
    .m_rp_req_addr  (m_rp_req_addr),
    .m_rp_req_kind  (m_rp_req_kind),
    .hop_rd_valid   (hop_rd_valid),
    .hop_rd_ready   (hop_rd_ready),
    .hop_rd_addr    (hop_rd_addr),
    .hop_rd_kind    (hop_rd_kind),
    .m_rp_resp_valid(m_rp_resp_valid),
    .m_rp_resp_code (m_rp_resp_code),
    .hop_late_valid (hop_late_valid),
    .hop_late_tag   (hop_late_tag),
    .hop_late_data  (hop_late_data),
    .m_late_valid   (m_late_valid),
    .m_late_tag     (m_late_tag),
    .m_late_data    (m_late_data),
    .m_squash_valid (m_squash_valid),
    .m_squash_tag   (m_squash_tag),
    .train_valid    (train_valid),
    .rpl_issue      (rpl_issue),
    .busy           (busy),
    .kill           (kill),
    .s3_mismatch    (s3_mismatch),
    .late_valid_reg (late_valid_reg),
    .late_removed   (late_removed),
    .wait_flush_reg (wait_flush_reg),
    .hold_reg       (hold_reg),
    .pass_count     (pass_count)
);
