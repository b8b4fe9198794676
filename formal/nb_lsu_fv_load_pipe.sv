// ============================================================================
// nb_lsu_fv_load_pipe.sv : load pipe split merge proof harness
// ============================================================================
`include "nb_lsu_defs.vh"

// One load pipe at four-entry queues. The harness follows every load that
// the pipe takes through its stages by the issue timing of the interface and
// forms the unresolved flag and bound that its entry write must carry.
module nb_lsu_fv_load_pipe (
    input logic clk,

    // issue port and entry read
    input logic       issue_valid,
    input logic [7:0] issue_tag,
    input logic [1:0] issue_idx,
    input logic [7:0] issue_base,
    input logic [1:0] issue_high,
    input logic [7:0] issue_offset,
    input logic [1:0] entry_size,
    input logic       entry_signed,
    input logic [2:0] entry_op,
    input logic [2:0] entry_sq_pos,
    input logic       entry_pred_valid,
    input logic [2:0] entry_pred_sq,

    // re-issue from the load queue
    input logic       reissue_valid,
    input logic [1:0] reissue_idx,
    input logic [7:0] reissue_tag,
    input logic [7:0] reissue_va,
    input logic [1:0] reissue_high,
    input logic [1:0] reissue_size,
    input logic       reissue_signed,
    input logic [2:0] reissue_op,
    input logic [2:0] reissue_sq_pos,

    // DTLB and L1D answers
    input logic       tlb_hit,
    input logic [7:0] tlb_pa,
    input logic [1:0] tlb_fault,
    input logic       tlb_io,
    input logic       l1_valid,
    input logic [1:0] l1_code,
    input logic [3:0] l1_mshr,

    // store queue and store buffer search results
    input logic        sq_fwd,
    input logic        sq_wait,
    input logic [ 2:0] sq_wait_ptr,
    input logic        sq_wait_data,
    input logic        sq_unres,
    input logic [ 2:0] sq_bound,
    input logic        pred_pending,
    input logic [15:0] sb_mask,

    // epochs and wraps
    input logic [63:0] snoop_epochs,
    input logic        fill_epoch,
    input logic        rpl_epoch,
    input logic [63:0] snoop_wrap,
    input logic        fill_wrap,
    input logic        rpl_wrap,
    input logic        seq_wrap,

    // wake events, flush and head
    input logic       walk_done,
    input logic [2:0] sq_head_ptr,
    input logic       sq_data_valid,
    input logic [1:0] sq_data_idx,
    input logic       flush_valid,
    input logic [7:0] flush_tag,
    input logic [7:0] head_tag
);

    localparam LQ_DEPTH = 4;
    localparam SQ_DEPTH = 4;
    localparam IDX_W = 2;
    localparam PTR_W = 3;
    localparam TAG_W = `NB_TAG_W;
    localparam WAKE_W = `NB_WAKE_W;
    localparam LINE_BYTES = 64;

    // ========================================================================
    // Reset in the first cycle
    // ========================================================================
    logic rst;
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;
    assign rst = init;

    // ========================================================================
    // Unit under proof
    // ========================================================================
    logic [      63:0] s_ld_base;
    logic [      63:0] s_ld_offset;
    logic [      63:0] rei_va;
    logic              s_ld_ready;
    logic              rei_accept;
    logic [IDX_W-1:0]  l0_idx;
    logic              srch_valid;
    logic              wr_valid;
    logic [IDX_W-1:0]  wr_idx;
    logic              wr_done;
    logic [WAKE_W-1:0] wr_wake;
    logic              wr_split;
    logic              wr_unres;
    logic [PTR_W-1:0]  wr_bound;

    // upper bits equal or not, so that canonical and non-canonical are reached
    assign s_ld_base   = {{17{issue_high[1]}}, {39{issue_high[0]}}, issue_base};
    assign s_ld_offset = {56'd0, issue_offset};
    assign rei_va      = {{17{reissue_high[1]}}, {39{reissue_high[0]}}, reissue_va};

    nb_lsu_load_pipe #(
        .LQ_DEPTH  (LQ_DEPTH),
        .SQ_DEPTH  (SQ_DEPTH),
        .EPOCH_W   (1),
        .GRAN_SET_W(3)
    ) u_load_pipe (
        .clk             (clk),
        .rst             (rst),
        .s_ld_valid      (issue_valid),
        .s_ld_ready      (s_ld_ready),
        .s_ld_tag        (issue_tag),
        .s_ld_lq_idx     (issue_idx),
        .s_ld_base       (s_ld_base),
        .s_ld_offset     (s_ld_offset),
        .m_ld_wake_valid (),
        .m_ld_wake_tag   (),
        .m_ld_wb_valid   (),
        .m_ld_wb_tag     (),
        .m_ld_wb_data    (),
        .m_ld_wb_fault   (),
        .m_ld_cancel     (),
        .m_tlb_req_valid (),
        .m_tlb_req_vaddr (),
        .m_tlb_req_store (),
        .m_tlb_resp_hit  (tlb_hit),
        .m_tlb_resp_paddr({40'd0, tlb_pa}),
        .m_tlb_resp_fault(tlb_fault),
        .m_tlb_resp_io   (tlb_io),
        .m_l1_req_valid  (),
        .m_l1_req_offset (),
        .m_l1_req_size   (),
        .m_l1_tag_ppn    (),
        .m_l1_tag_kill   (),
        .m_l1_resp_valid (l1_valid),
        .m_l1_resp_code  (l1_code),
        .m_l1_resp_mshr  (l1_mshr),
        .m_l1_resp_data  (128'd0),
        .flush_valid     (flush_valid),
        .flush_tag       (flush_tag),
        .head_tag        (head_tag),
        .l0_idx          (l0_idx),
        .l0_size         (entry_size),
        .l0_signed       (entry_signed),
        .l0_op           (entry_op),
        .l0_sq_pos       (entry_sq_pos),
        .l0_pred_valid   (entry_pred_valid),
        .l0_pred_sq      (entry_pred_sq),
        .rei_valid       (reissue_valid),
        .rei_idx         (reissue_idx),
        .rei_tag         (reissue_tag),
        .rei_va          (rei_va),
        .rei_size        (reissue_size),
        .rei_signed      (reissue_signed),
        .rei_op          (reissue_op),
        .rei_sq_pos      (reissue_sq_pos),
        .rei_accept      (rei_accept),
        .srch_valid      (srch_valid),
        .srch_line       (),
        .srch_mask       (),
        .srch_off        (),
        .srch_sq_pos     (),
        .srch_fwd        (sq_fwd),
        .srch_data       (64'd0),
        .srch_wait       (sq_wait),
        .srch_wait_ptr   (sq_wait_ptr),
        .srch_wait_data  (sq_wait_data),
        .srch_unres      (sq_unres),
        .srch_unres_ssit ('0),
        .srch_bound      (sq_bound),
        .pred_ptr        (),
        .pred_pending    (pred_pending),
        .sbs_valid       (),
        .sbs_line        (),
        .sbs_dw          (),
        .sbs_data        (128'd0),
        .sbs_mask        (sb_mask),
        .snoop_epochs    (snoop_epochs),
        .fill_epoch      (fill_epoch),
        .rpl_epoch       (rpl_epoch),
        .snoop_wrap      (snoop_wrap),
        .fill_wrap       (fill_wrap),
        .rpl_wrap        (rpl_wrap),
        .seq_wrap        (seq_wrap),
        .walk_done       (walk_done),
        .sq_head_ptr     (sq_head_ptr),
        .sq_data_valid   (sq_data_valid),
        .sq_data_idx     (sq_data_idx),
        .wr_valid        (wr_valid),
        .wr_idx          (wr_idx),
        .wr_done         (wr_done),
        .wr_fault        (),
        .wr_wake         (wr_wake),
        .wr_wake_id      (),
        .wr_wake_data    (),
        .wr_wake_now     (),
        .wr_va           (),
        .wr_pa           (),
        .wr_pa_hi        (),
        .wr_split        (wr_split),
        .wr_io           (),
        .wr_value        (),
        .wr_unres        (wr_unres),
        .wr_unres_ssit   (),
        .wr_snoop0       (),
        .wr_snoop1       (),
        .wr_bucket0      (),
        .wr_bucket1      (),
        .wr_fill         (),
        .wr_rpl          (),
        .wr_wrapped      (),
        .wr_bound        (wr_bound),
        .wr_gran0        (),
        .wr_gran1        (),
        .wr_gran1_en     (),
        .fault_valid     (),
        .fault_tag       (),
        .fault_cause     (),
        .fault_vaddr     (),
        .cnt_fwd_sq      (),
        .cnt_fwd_sb      ()
    );

    // ========================================================================
    // Neighbour rules
    // ========================================================================
    logic searched;

    always_ff @(posedge clk) begin
        if (rst) begin
            searched <= 1'b0;
        end else begin
            searched <= srch_valid;
        end
    end

    // A search answers in the next cycle, and a cycle without one gets
    // nothing. The bound is left free even without the flag.
    always_comb begin
        assume ((entry_op == `NB_OP_LOAD) || (entry_op == `NB_OP_LR));
        assume ((reissue_op == `NB_OP_LOAD) || (reissue_op == `NB_OP_LR));
        assume (!(sq_fwd && sq_wait));
        assume (!sq_wait_data || sq_wait);
        assume (searched || !(sq_fwd || sq_wait || sq_unres));
        assume (!flush_valid || (flush_tag != head_tag));
    end

    // ========================================================================
    // Loads in flight
    // ========================================================================
    // A load taken in cycle 0 searches its first line in cycle 2 and gets the
    // result in cycle 3. A line-crossing load searches its second line one
    // cycle later. A flush removes a load in any cycle in which its age is at
    // least the flush age.
    function automatic logic killed(input logic [TAG_W-1:0] tag);
        return flush_valid && (TAG_W'(tag - head_tag) >= TAG_W'(flush_tag - head_tag));
    endfunction

    logic             issue_take;
    logic             reissue_take;
    logic             take;
    logic [TAG_W-1:0] take_tag;
    logic [IDX_W-1:0] take_idx;
    logic [      7:0] take_va;
    logic [      1:0] take_size;
    logic             take_lr;
    logic [      7:0] take_end;
    logic             take_split;

    assign issue_take   = issue_valid && s_ld_ready;
    assign reissue_take = reissue_valid && rei_accept;
    assign take         = issue_take || reissue_take;
    assign take_tag     = reissue_take ? reissue_tag : issue_tag;
    assign take_idx     = reissue_take ? reissue_idx : issue_idx;
    assign take_va      = reissue_take ? reissue_va : 8'(issue_base + issue_offset);
    assign take_size    = reissue_take ? reissue_size : entry_size;
    assign take_lr      = reissue_take ? (reissue_op == `NB_OP_LR) : (entry_op == `NB_OP_LR);

    // An LR that crosses a line is misaligned and faults in one pass.
    assign take_end     = {2'b00, take_va[5:0]} + (8'd1 << take_size);
    assign take_split   = !take_lr && (take_end > 8'(LINE_BYTES));

    logic             st1_valid;
    logic [TAG_W-1:0] st1_tag;
    logic [IDX_W-1:0] st1_idx;
    logic             st1_split;
    logic             st1_reissue;
    logic             st2_valid;
    logic [TAG_W-1:0] st2_tag;
    logic [IDX_W-1:0] st2_idx;
    logic             st2_split;
    logic             st2_reissue;
    logic             st3_valid;
    logic [TAG_W-1:0] st3_tag;
    logic [IDX_W-1:0] st3_idx;
    logic             st3_split;
    logic             st3_reissue;
    logic             st4_valid;
    logic [TAG_W-1:0] st4_tag;
    logic [IDX_W-1:0] st4_idx;
    logic             st4_reissue;
    logic             first_unres;
    logic [PTR_W-1:0] first_bound;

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
        st1_tag     <= take_tag;
        st1_idx     <= take_idx;
        st1_split   <= take_split;
        st1_reissue <= reissue_take;
        st2_tag     <= st1_tag;
        st2_idx     <= st1_idx;
        st2_split   <= st1_split;
        st2_reissue <= st1_reissue;
        st3_tag     <= st2_tag;
        st3_idx     <= st2_idx;
        st3_split   <= st2_split;
        st3_reissue <= st2_reissue;
        st4_tag     <= st3_tag;
        st4_idx     <= st3_idx;
        st4_reissue <= st3_reissue;
        first_unres <= sq_unres;
        first_bound <= sq_unres ? sq_bound : '0;
    end

    // ========================================================================
    // Expected entry write
    // ========================================================================
    // A half without the flag has no bound. Both halves count their bound back
    // from the load's own SQ position, so the larger one is the older store.
    logic             write_single;
    logic             write_split;
    logic [PTR_W-1:0] half_bound;
    logic [PTR_W-1:0] split_bound;

    assign write_single = st3_valid && !st3_split && !killed(st3_tag);
    assign write_split  = st4_valid && !killed(st4_tag);
    assign half_bound   = sq_unres ? sq_bound : '0;
    assign split_bound  = (first_bound > half_bound) ? first_bound : half_bound;

    // ========================================================================
    // Property: a split load keeps the older bound and both flags
    // ========================================================================
    always_comb begin
        if (!rst) begin
            assert (!(write_single && write_split));
            assert (wr_valid == (write_single || write_split));
            assert (!write_single || ((wr_idx == st3_idx) && !wr_split));
            assert (!write_single || ((wr_unres == sq_unres) && (wr_bound == half_bound)));
            assert (!write_split || ((wr_idx == st4_idx) && wr_split));
            assert (!write_split || (wr_unres == (first_unres || sq_unres)));
            assert (!write_split || (wr_bound == split_bound));
        end
    end

    // ========================================================================
    // Cases reached
    // ========================================================================
    logic [LQ_DEPTH-1:0] parked;

    always_ff @(posedge clk) begin
        if (rst) begin
            parked <= '0;
        end else if (write_split) begin
            parked[st4_idx] <= !wr_done;
        end
    end

    always_comb begin
        if (!rst) begin
            cover (write_split && first_unres && !sq_unres);
            cover (write_split && !first_unres && sq_unres);
            cover (write_split && first_unres && sq_unres && (first_bound > half_bound));
            cover (write_split && first_unres && sq_unres && (first_bound < half_bound));
            cover (write_split && (wr_wake == `NB_WAKE_TLB));
            cover (write_split && (wr_wake == `NB_WAKE_STORE));
            cover (write_split && (wr_wake == `NB_WAKE_L1_MISS));
            cover (write_split && (wr_wake == `NB_WAKE_L1_RETRY));
            cover (write_split && st4_reissue && parked[st4_idx] && wr_done && first_unres);
            cover (st2_valid && st2_split && killed(st2_tag));
            cover (st3_valid && st3_split && killed(st3_tag));
            cover (st4_valid && killed(st4_tag));
        end
    end

endmodule
