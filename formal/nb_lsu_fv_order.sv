// ============================================================================
// nb_lsu_fv_order.sv : load queue program order proof harness
// ============================================================================
`include "nb_lsu_defs.vh"

// Queue control and the load queue at four entries, driven by a ROB model
// that allocates only ops with a load queue entry and no store queue entry.
module nb_lsu_fv_order (
    input logic clk,

    // ROB actions
    input logic [2:0] alloc_n,
    input logic [11:0] alloc_op,
    input logic [2:0] commit_n,
    input logic       flush_req,
    input logic [2:0] flush_at,
    input logic [2:0] check_step,
    input logic       mode_hold,

    // pipe writes and events, left free
    input logic [  1:0] wr_valid,
    input logic [  3:0] wr_idx,
    input logic [  1:0] wr_done,
    input logic [  1:0] wr_fault,
    input logic [  5:0] wr_wake,
    input logic [  5:0] wr_wake_id,
    input logic [  1:0] wr_wake_data,
    input logic [  1:0] wr_wake_now,
    input logic [  1:0] rei_accept,
    input logic         hop_done,
    input logic         ev_fill_valid,
    input logic [  3:0] ev_fill_mshr,
    input logic         walk_done,
    input logic         sq_res_valid,
    input logic [  2:0] sq_res_ptr,
    input logic         sq_data_valid,
    input logic [  1:0] sq_data_idx,
    input logic         any_wrap,
    input logic [  3:0] l0_idx
);

    localparam LQ_DEPTH = 4;
    localparam SQ_DEPTH = 4;
    localparam IDX_W = 2;
    localparam PTR_W = 3;
    localparam TAG_W = `NB_TAG_W;
    localparam EPOCH_W = 2;

    // ========================================================================
    // Reset in the first cycle
    // ========================================================================
    logic rst;
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;
    assign rst = init;

    // ========================================================================
    // ROB model
    // ========================================================================
    logic [TAG_W-1:0] base_tag;
    logic [TAG_W-1:0] next_tag;
    logic [TAG_W-1:0] head_tag;
    logic [TAG_W-1:0] flush_tag;
    logic             flush_valid;
    logic [PTR_W-1:0] chk_ptr;
    logic [      3:0] alloc_valid;
    logic [     31:0] alloc_tag;
    logic [      3:0] commit_valid;
    logic [     31:0] commit_tag;
    logic [TAG_W-1:0] in_flight;

    logic [PTR_W-1:0] head_ptr;
    logic [PTR_W-1:0] tail_ptr;
    logic [      2:0] lq_free;
    logic [      2:0] cready;
    logic [      2:0] lq_commit_n;
    logic [PTR_W-1:0] used;
    logic [PTR_W-1:0] held;
    logic             recover;
    logic [PTR_W-1:0] checked;

    assign head_tag    = base_tag - 8'd1;
    assign flush_valid = flush_req;
    assign flush_tag   = base_tag + TAG_W'(flush_at);
    assign in_flight   = next_tag - base_tag;
    assign used        = tail_ptr - head_ptr;

    // The tail moves back in the cycle after a flush, so the entries held then
    // are counted from the ROB model.
    assign recover     = u_queue_ctrl.recover_reg;
    assign held        = recover ? PTR_W'(in_flight) : used;
    assign checked     = chk_ptr - head_ptr;

    always_comb begin
        for (int k = 0; k < 4; k++) begin
            alloc_valid[k]         = (k < alloc_n);
            alloc_tag[k*8+:8]      = next_tag + 8'(k);
            commit_valid[k]        = (k < commit_n);
            commit_tag[k*8+:8]     = base_tag + 8'(k);
        end
    end

    always_comb begin
        assume (alloc_n <= lq_free);
        assume (!flush_valid || (alloc_n == 3'd0));
        assume (commit_n <= cready);
        assume (!flush_valid || ((flush_at <= in_flight) && (flush_at >= commit_n)));
        for (int k = 0; k < 4; k++) begin
            logic [2:0] op;
            op = alloc_op[k*3+:3];
            assume ((op == `NB_OP_LOAD) || (op == `NB_OP_LR) || (op == `NB_OP_FENCE));
        end

        // pipes write only entries in the queue, two different ones
        for (int p = 0; p < 2; p++) begin
            logic [IDX_W-1:0] at;
            at = wr_idx[p*2+:2];
            assume (!wr_valid[p] || (IDX_W'(at - head_ptr[IDX_W-1:0]) < held));
        end
        assume (!(&wr_valid) || (wr_idx[1:0] != wr_idx[3:2]));
    end

    // the in-order check moves forward inside the queue
    logic [PTR_W-1:0] chk_moved;

    assign chk_moved = (check_step <= (held - checked)) ? chk_ptr + check_step : chk_ptr;

    always_ff @(posedge clk) begin
        if (rst) begin
            base_tag <= '0;
            next_tag <= '0;
            chk_ptr  <= '0;
        end else begin
            base_tag <= base_tag + 8'(lq_commit_n);
            if (flush_valid) begin
                next_tag <= flush_tag;
            end else begin
                next_tag <= next_tag + 8'(alloc_n);
            end

            if (flush_valid && ((chk_moved - head_ptr) > flush_at)) begin
                chk_ptr <= head_ptr + flush_at;
            end else begin
                chk_ptr <= chk_moved;
            end
        end
    end

    // ========================================================================
    // Units under proof
    // ========================================================================
    logic [IDX_W:0]   flush_keep;
    logic [     31:0] head_tags;
    logic [      3:0] head_valid;
    logic [      2:0] ready_n;
    logic [      7:0] lq_alloc_idx;
    logic [      3:0] lq_alloc_valid;
    logic [     11:0] lq_alloc_sq_pos;

    nb_lsu_queue_ctrl #(
        .LQ_DEPTH(LQ_DEPTH),
        .SQ_DEPTH(SQ_DEPTH)
    ) u_queue_ctrl (
        .clk            (clk),
        .rst            (rst),
        .s_alloc_valid  (alloc_valid),
        .s_alloc_op     (alloc_op),
        .s_alloc_lq_idx (),
        .s_alloc_sq_idx (),
        .s_alloc_lq_free(lq_free),
        .s_alloc_sq_free(),
        .lq_alloc_valid (lq_alloc_valid),
        .lq_alloc_idx   (lq_alloc_idx),
        .lq_alloc_sq_pos(lq_alloc_sq_pos),
        .sq_alloc_valid (),
        .sq_alloc_ptr   (),
        .s_commit_valid (commit_valid),
        .s_commit_tag   (commit_tag),
        .lq_head_tags   (head_tags),
        .lq_head_valid  (head_valid),
        .sq_cmt_tags    ('0),
        .sq_cmt_valid   ('0),
        .lq_commit_n    (lq_commit_n),
        .sq_commit_n    (),
        .flush_valid    (flush_valid),
        .lq_flush_keep  (flush_keep),
        .sq_flush_keep  ('0),
        .sq_drain       (1'b0),
        .lq_head_ptr    (head_ptr),
        .lq_tail_ptr    (tail_ptr),
        .sq_head_ptr    (),
        .sq_cmt_ptr     (),
        .sq_tail_ptr    (),
        .lq_ready_n     (ready_n),
        .sq_ready_n     (3'd0),
        .m_cready_lq    (cready),
        .m_cready_sq    (),
        .head_tag       (head_tag),
        .flush_tag      (flush_tag),
        .fault_valid    (3'b000),
        .fault_tag      ('0),
        .fault_cause    ('0),
        .fault_vaddr    ('0),
        .m_fault_valid  (),
        .m_fault_tag    (),
        .m_fault_cause  (),
        .m_fault_vaddr  (),
        .mode_hold      (mode_hold),
        .lq_empty       (),
        .sq_empty       (),
        .cnt_lq_full    (),
        .cnt_sq_full    ()
    );

    nb_lsu_load_queue #(
        .LQ_DEPTH(LQ_DEPTH),
        .SQ_DEPTH(SQ_DEPTH),
        .EPOCH_W (EPOCH_W)
    ) u_load_queue (
        .clk           (clk),
        .rst           (rst),
        .alloc_valid   (lq_alloc_valid),
        .alloc_idx     (lq_alloc_idx),
        .alloc_sq_pos  (lq_alloc_sq_pos),
        .alloc_tag     (alloc_tag),
        .alloc_op      (alloc_op),
        .alloc_func    ('0),
        .alloc_size    ('0),
        .alloc_signed  ('0),
        .alloc_aq      ('0),
        .alloc_rl      ('0),
        .alloc_ssit    ('0),
        .pred_valid    ('0),
        .pred_lq_idx   ('0),
        .pred_sq_ptr   ('0),
        .head_ptr      (head_ptr),
        .tail_ptr      (tail_ptr),
        .commit_n      (lq_commit_n),
        .sq_head_ptr   ('0),
        .head_tag      (head_tag),
        .flush_valid   (flush_valid),
        .flush_tag     (flush_tag),
        .flush_keep    (flush_keep),
        .head_tags     (head_tags),
        .head_valid    (head_valid),
        .chk_ptr       (chk_ptr),
        .ready_n       (ready_n),
        .l0_idx        (l0_idx),
        .l0_size       (),
        .l0_signed     (),
        .l0_op         (),
        .l0_sq_pos     (),
        .l0_pred_valid (),
        .l0_pred_sq    (),
        .rei_valid     (),
        .rei_idx       (),
        .rei_tag       (),
        .rei_va        (),
        .rei_size      (),
        .rei_signed    (),
        .rei_op        (),
        .rei_sq_pos    (),
        .rei_accept    (rei_accept),
        .wr_valid      (wr_valid),
        .wr_idx        (wr_idx),
        .wr_done       (wr_done),
        .wr_fault      (wr_fault),
        .wr_wake       (wr_wake),
        .wr_wake_id    (wr_wake_id),
        .wr_wake_data  (wr_wake_data),
        .wr_wake_now   (wr_wake_now),
        .wr_va         ('0),
        .wr_pa         ('0),
        .wr_pa_hi      ('0),
        .wr_split      ('0),
        .wr_io         ('0),
        .wr_value      ('0),
        .wr_unres      ('0),
        .wr_unres_ssit ('0),
        .wr_snoop0     ('0),
        .wr_snoop1     ('0),
        .wr_bucket0    ('0),
        .wr_bucket1    ('0),
        .wr_fill       ('0),
        .wr_rpl        ('0),
        .wr_wrapped    ('0),
        .ev_fill_valid (ev_fill_valid),
        .ev_fill_mshr  (ev_fill_mshr),
        .walk_done     (walk_done),
        .sq_res_valid  (sq_res_valid),
        .sq_res_ptr    (sq_res_ptr),
        .sq_data_valid (sq_data_valid),
        .sq_data_idx   (sq_data_idx),
        .any_wrap      (any_wrap),
        .win_valid     (),
        .win_done      (),
        .win_nocheck   (),
        .win_reord     (),
        .win_unres     (),
        .win_wrapped   (),
        .win_split     (),
        .win_snoop0    (),
        .win_snoop1    (),
        .win_bucket0   (),
        .win_bucket1   (),
        .win_fill      (),
        .win_rpl       (),
        .det_tag       (),
        .det_pa        (),
        .det_pa_hi     (),
        .det_size      (),
        .det_signed    (),
        .det_sq_pos    (),
        .det_ssit      (),
        .det_unres_ssit(),
        .val_rd_en     (1'b0),
        .val_rd_idx    ('0),
        .val_rd_data   (),
        .hd_valid      (),
        .hd_tag        (),
        .hd_op         (),
        .hd_func       (),
        .hd_size       (),
        .hd_signed     (),
        .hd_aq         (),
        .hd_rl         (),
        .hd_pa         (),
        .hd_io         (),
        .hd_wait       (),
        .hd_fault      (),
        .hop_done      (hop_done),
        .cnt_ld_commit (),
        .cnt_wait_st   (),
        .cnt_pred      (),
        .cnt_l1_retry  (),
        .cnt_l1_miss   (),
        .cnt_tlb_miss  ()
    );

    // ========================================================================
    // Properties
    // ========================================================================
    logic [      3:0] valid;
    logic [      3:0] remove;
    logic [      3:0] commit_hit;
    logic [      3:0] alloc_hit;
    logic [      3:0] in_queue;
    logic [      3:0] age_ok;
    logic [      3:0] suffix_ok;
    logic [      3:0] alloc_ok;
    logic [      3:0] commit_ok;
    logic [IDX_W-1:0] offset   [0:3];
    logic [TAG_W-1:0] tag      [0:3];
    logic [IDX_W:0]   kept;

    assign valid      = u_load_queue.u_entries.valid_reg;
    assign remove     = u_load_queue.u_entries.remove;
    assign commit_hit = u_load_queue.u_entries.commit_hit;
    assign alloc_hit  = u_load_queue.u_entries.alloc_hit;

    always_comb begin
        kept = '0;
        for (int i = 0; i < 4; i++) begin
            tag[i]      = u_load_queue.u_entries.tag_reg[i];
            offset[i]   = IDX_W'(i - head_ptr[IDX_W-1:0]);
            in_queue[i] = ({1'b0, offset[i]} < held);
            kept        = kept + (IDX_W + 1)'(valid[i]);
        end

        for (int i = 0; i < 4; i++) begin
            logic [IDX_W-1:0] tail_offset;
            int unsigned      next;
            tail_offset = IDX_W'(i - tail_ptr[IDX_W-1:0]);
            next        = (i + 1) % 4;

            // each entry holds the tag its place in program order gives it
            age_ok[i]    = !valid[i] || ((tag[i] - head_tag) == 8'(offset[i]) + 8'd1);

            // removed entries are followed only by removed entries
            suffix_ok[i] = !(remove[i] && valid[next] && (offset[next] > offset[i])) ||
                           remove[next];

            // new entries only at the tail, never over a valid entry
            alloc_ok[i]  = !alloc_hit[i] ||
                           (!valid[i] && ({1'b0, tail_offset} < alloc_n) && !flush_valid);

            // commits take the oldest entries that passed the check
            commit_ok[i] = !commit_hit[i] || (valid[i] && ({1'b0, offset[i]} < checked));
        end
    end

    always_comb begin
        if (!rst) begin
            assert (valid == in_queue);
            assert (&age_ok);
            assert (&suffix_ok);
            assert (&alloc_ok);
            assert (&commit_ok);
            assert (!recover || (flush_keep == kept));
            assert (lq_commit_n == commit_n);
            assert (used <= 3'd4);
            assert (recover || (TAG_W'(used) == in_flight));
            assert (!recover || (in_flight <= TAG_W'(used)));
            assert (checked <= used);
            assert (cready <= checked);
            assert (lq_free <= 3'd4 - used);
        end
    end

endmodule
