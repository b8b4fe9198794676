// ============================================================================
// nb_lsu_store_queue_chk.sv : store queue search, resolve and drain checks
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_store_queue_chk #(
    parameter int SQ_DEPTH = 64,
    parameter int SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter int SQ_PTR_W = SQ_IDX_W + 1
) (
    input logic clk,
    input logic rst,

    // ports
    input logic                        s_sta_valid,
    input logic                        s_sta_ready,
    input logic [        `NB_XLEN-1:0] s_sta_base,
    input logic [        `NB_XLEN-1:0] s_sta_offset,
    input logic                        s_std_ready,
    input logic                        m_tlb_resp_hit,
    input logic                        m_tlb_resp_io,
    input logic [                 3:0] alloc_valid,
    input logic [      4*SQ_PTR_W-1:0] alloc_ptr,
    input logic [      4*`NB_OP_W-1:0] alloc_op,
    input logic [        SQ_PTR_W-1:0] head_ptr,
    input logic [        SQ_PTR_W-1:0] cmt_ptr,
    input logic                        flush_valid,
    input logic [                 1:0] srch_valid,
    input logic [    2*`NB_LINE_W-1:0] srch_line,
    input logic [2*`NB_LINE_BYTES-1:0] srch_mask,
    input logic [      2*SQ_PTR_W-1:0] srch_sq_pos,
    input logic [                 1:0] srch_fwd,
    input logic [                 1:0] srch_wait,
    input logic [      2*SQ_PTR_W-1:0] srch_wait_ptr,
    input logic [                 1:0] srch_wait_data,
    input logic [                 1:0] srch_unres,
    input logic [      2*SQ_PTR_W-1:0] srch_bound,
    input logic                        res_valid,
    input logic [        SQ_PTR_W-1:0] res_ptr,
    input logic                        fault_valid,
    input logic                        drn_valid,
    input logic                        drn_ready,
    input logic [      `NB_LINE_W-1:0] drn_line,
    input logic [  `NB_LINE_OFF_W-1:0] drn_off,
    input logic [  `NB_LINE_BYTES-1:0] drn_mask,
    input logic [        `NB_XLEN-1:0] drn_data,
    input logic [       `NB_DRN_W-1:0] drn_kind,
    input logic                        drn_writes,
    input logic                        drain,

    // entry state
    input logic [      SQ_DEPTH-1:0] valid_reg,
    input logic [      SQ_DEPTH-1:0] wrap_reg,
    input logic [      SQ_DEPTH-1:0] plain_reg,
    input logic [      SQ_DEPTH-1:0] split_reg,
    input logic [      SQ_DEPTH-1:0] io_reg,
    input logic [      SQ_DEPTH-1:0] fault_reg,
    input logic [      SQ_DEPTH-1:0] data_ok_reg,
    input logic [      SQ_DEPTH-1:0] lo_ok_reg,
    input logic [      SQ_DEPTH-1:0] hi_ok_reg,
    input logic [      SQ_DEPTH-1:0] data_ok_next,
    input logic [    `NB_LINE_W-1:0] line_lo_reg[SQ_DEPTH],
    input logic [    `NB_LINE_W-1:0] line_hi_reg[SQ_DEPTH],
    input logic [`NB_LINE_BYTES-1:0] mask_lo_reg[SQ_DEPTH],
    input logic [`NB_LINE_BYTES-1:0] mask_hi_reg[SQ_DEPTH],

    // store-address pipe
    input logic                  s0_live,
    input logic [  `NB_OP_W-1:0] s0_op,
    input logic [`NB_SIZE_W-1:0] s0_size,
    input logic [  SQ_IDX_W-1:0] s_sta_sq_idx,
    input logic                  s1_live,
    input logic                  s1_valid_reg,
    input logic                  s1_new_reg,
    input logic [  SQ_IDX_W-1:0] s1_idx_reg,
    input logic                  s1_more_reg,
    input logic                  rei_live,
    input logic                  s2_valid_reg,
    input logic                  s2_hi_reg,
    input logic [  SQ_IDX_W-1:0] s2_idx_reg,
    input logic                  xl_fault,
    input logic [`NB_LINE_W-1:0] s2_line,
    input logic [  SQ_DEPTH-1:0] s2_hit_lo,
    input logic [  SQ_DEPTH-1:0] s2_hit_hi,
    input logic [  SQ_DEPTH-1:0] s2_fault
);

    // ========================================================================
    // Helpers
    // ========================================================================
    function automatic int ptr_dist(logic [SQ_PTR_W-1:0] from, logic [SQ_PTR_W-1:0] to);
        int a;
        int b;
        a = from[SQ_IDX_W] * SQ_DEPTH + from[SQ_IDX_W-1:0];
        b = to[SQ_IDX_W] * SQ_DEPTH + to[SQ_IDX_W-1:0];
        return (b - a + 2 * SQ_DEPTH) % (2 * SQ_DEPTH);
    endfunction

    function automatic logic [SQ_PTR_W-1:0] ptr_inc(logic [SQ_PTR_W-1:0] ptr);
        if (ptr[SQ_IDX_W-1:0] == SQ_DEPTH - 1) return {~ptr[SQ_IDX_W], {SQ_IDX_W{1'b0}}};
        return ptr + 1'b1;
    endfunction

    // ========================================================================
    // Search inputs seen in L2
    // ========================================================================
    logic [      SQ_PTR_W-1:0] l3_head[2];
    logic [      SQ_PTR_W-1:0] l3_pos [2];
    logic [`NB_LINE_BYTES-1:0] l3_mask[2];

    always_ff @(posedge clk) begin
        for (int p = 0; p < 2; p++) begin
            l3_head[p] <= head_ptr;
            l3_pos[p]  <= srch_sq_pos[p*SQ_PTR_W+:SQ_PTR_W];
            l3_mask[p] <= srch_mask[p*`NB_LINE_BYTES+:`NB_LINE_BYTES];
        end
    end

    // ========================================================================
    // Translated halves, tracked from DTLB hits in S2
    // ========================================================================
    logic [SQ_DEPTH-1:0] seen_lo;
    logic [SQ_DEPTH-1:0] seen_hi;

    always_ff @(posedge clk) begin
        if (rst) begin
            seen_lo <= '0;
            seen_hi <= '0;
        end else begin
            if (s2_valid_reg && m_tlb_resp_hit) begin
                if (s2_hi_reg) seen_hi[s2_idx_reg] <= 1'b1;
                else seen_lo[s2_idx_reg] <= 1'b1;
            end
            for (int k = 0; k < 4; k++) begin
                if (alloc_valid[k]) begin
                    seen_lo[alloc_ptr[k*SQ_PTR_W+:SQ_IDX_W]] <= 1'b0;
                    seen_hi[alloc_ptr[k*SQ_PTR_W+:SQ_IDX_W]] <= 1'b0;
                end
            end
        end
    end

    wire [SQ_IDX_W-1:0] res_idx = res_ptr[SQ_IDX_W-1:0];
    wire lo_now = s2_valid_reg & m_tlb_resp_hit & ~s2_hi_reg & (s2_idx_reg == res_idx);
    wire hi_now = s2_valid_reg & m_tlb_resp_hit & s2_hi_reg & (s2_idx_reg == res_idx);

    // ========================================================================
    // Resolution record, for the unresolved flag and bound
    // ========================================================================
    // Line crossing follows the issued address. The record takes from the
    // pipe only which half is in S2 and whether its translation faults.
    logic [SQ_DEPTH-1:0] rec_fence;
    logic [SQ_DEPTH-1:0] rec_cross;
    logic [SQ_DEPTH-1:0] rec_lo;
    logic [SQ_DEPTH-1:0] rec_hi;
    logic [SQ_DEPTH-1:0] rec_fault;
    logic [SQ_DEPTH-1:0] rec_lo_now;
    logic [SQ_DEPTH-1:0] rec_hi_now;
    logic [SQ_DEPTH-1:0] rec_fault_now;
    logic [SQ_DEPTH-1:0] resolved_seen;
    logic                sta_cross;

    wire pass_on = s2_valid_reg && valid_reg[s2_idx_reg] && !rec_fault[s2_idx_reg];
    wire pass_hit = m_tlb_resp_hit && !xl_fault;

    always_comb begin
        logic [`NB_XLEN-1:0] va;
        logic [         2:0] align;
        logic [         6:0] last;
        logic                atomic;
        va        = s_sta_base + s_sta_offset;
        align     = {s0_size == `NB_SZ_DOUBLE, s0_size[1], s0_size != `NB_SZ_BYTE};
        last      = {1'b0, va[5:0]} + 7'(align);
        atomic    = (s0_op == `NB_OP_SC) || (s0_op == `NB_OP_AMO);
        sta_cross = last[6] && !(atomic && |(va[2:0] & align));
    end

    // a second half that faults before its first has translated is parked
    always_comb begin
        for (int i = 0; i < SQ_DEPTH; i++) begin
            logic here;
            here             = pass_on && (s2_idx_reg == i);
            rec_lo_now[i]    = rec_lo[i] || (here && !s2_hi_reg && pass_hit);
            rec_hi_now[i]    = rec_hi[i] || (here && s2_hi_reg && pass_hit);
            rec_fault_now[i] = rec_fault[i] || (here && xl_fault && (!s2_hi_reg || rec_lo[i]));
            resolved_seen[i] = rec_fence[i] || rec_fault_now[i] ||
                               (rec_lo_now[i] && (!rec_cross[i] || rec_hi_now[i]));
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            rec_fence <= '0;
            rec_cross <= '0;
            rec_lo    <= '0;
            rec_hi    <= '0;
            rec_fault <= '0;
        end else begin
            rec_lo    <= rec_lo_now;
            rec_hi    <= rec_hi_now;
            rec_fault <= rec_fault_now;
            if (s0_live) rec_cross[s_sta_sq_idx] <= sta_cross;
            for (int k = 0; k < 4; k++) begin
                if (alloc_valid[k] && !flush_valid) begin
                    logic [SQ_IDX_W-1:0] idx;
                    idx            = alloc_ptr[k*SQ_PTR_W+:SQ_IDX_W];
                    rec_fence[idx] <= (alloc_op[k*`NB_OP_W+:`NB_OP_W] == `NB_OP_FENCE_TSO);
                    rec_cross[idx] <= 1'b0;
                    rec_lo[idx]    <= 1'b0;
                    rec_hi[idx]    <= 1'b0;
                    rec_fault[idx] <= 1'b0;
                end
            end
        end
    end

    // ========================================================================
    // Oldest unresolved and youngest overlapping older store, in L2
    // ========================================================================
    logic [         1:0] l3_valid;
    logic [         1:0] l3_unres_seen;
    logic [SQ_PTR_W-1:0] l3_unres_dist [2];
    logic [SQ_PTR_W-1:0] l3_fwd_dist   [2];

    for (genvar p = 0; p < 2; p++) begin : g_l2
        logic                unres_seen;
        logic [SQ_PTR_W-1:0] unres_dist;
        logic [SQ_PTR_W-1:0] fwd_dist;

        always_comb begin
            logic [    `NB_LINE_W-1:0] ld_line;
            logic [`NB_LINE_BYTES-1:0] ld_mask;
            int                        older_n;
            int                        oldest;
            int                        after_fwd;
            ld_line    = srch_line[p*`NB_LINE_W+:`NB_LINE_W];
            ld_mask    = srch_mask[p*`NB_LINE_BYTES+:`NB_LINE_BYTES];
            older_n    = ptr_dist(head_ptr, srch_sq_pos[p*SQ_PTR_W+:SQ_PTR_W]);
            unres_seen = 1'b0;
            oldest     = 0;
            after_fwd  = 0;
            for (int k = SQ_DEPTH - 1; k >= 0; k--) begin
                int                    e;
                logic                  older;
                logic [`NB_LINE_W-1:0] lo_line;
                logic [`NB_LINE_W-1:0] hi_line;
                logic                  lo_hit;
                logic                  hi_hit;
                e       = (head_ptr[SQ_IDX_W-1:0] + k) % SQ_DEPTH;
                older   = valid_reg[e] && (k < older_n);
                lo_line = s2_hit_lo[e] ? s2_line : line_lo_reg[e];
                hi_line = s2_hit_hi[e] ? s2_line : line_hi_reg[e];
                lo_hit  = (lo_ok_reg[e] || s2_hit_lo[e]) && (lo_line == ld_line) &&
                          |(mask_lo_reg[e] & ld_mask);
                hi_hit  = (hi_ok_reg[e] || s2_hit_hi[e]) && (hi_line == ld_line) &&
                          |(mask_hi_reg[e] & ld_mask);
                if (older && !resolved_seen[e]) begin
                    unres_seen = 1'b1;
                    oldest     = k;
                end
                if (older && !fault_reg[e] && !s2_fault[e] && (lo_hit || hi_hit) &&
                    (after_fwd == 0)) begin
                    after_fwd = k + 1;
                end
            end
            unres_dist = SQ_PTR_W'(older_n - oldest);
            fwd_dist   = SQ_PTR_W'(older_n - after_fwd);
        end

        always_ff @(posedge clk) begin
            if (rst) begin
                l3_valid[p] <= 1'b0;
            end else begin
                l3_valid[p] <= srch_valid[p];
            end
            l3_unres_seen[p] <= unres_seen;
            l3_unres_dist[p] <= unres_dist;
            l3_fwd_dist[p]   <= fwd_dist;
        end
    end

    // ========================================================================
    // Drain order
    // ========================================================================
    logic [SQ_PTR_W-1:0] drain_ptr;
    logic drain_ptr_ok;

    always_ff @(posedge clk) begin
        if (rst) begin
            drain_ptr_ok <= 1'b0;
        end else if (!drain_ptr_ok) begin
            drain_ptr    <= drain ? ptr_inc(head_ptr) : head_ptr;
            drain_ptr_ok <= 1'b1;
        end else if (drain) begin
            drain_ptr <= ptr_inc(drain_ptr);
        end
    end

    // ========================================================================
    // Properties
    // ========================================================================
    for (genvar p = 0; p < 2; p++) begin : g_port
        wire [SQ_PTR_W-1:0] ptr = srch_wait_ptr[p*SQ_PTR_W+:SQ_PTR_W];
        wire [SQ_IDX_W-1:0] idx = ptr[SQ_IDX_W-1:0];

        // no forward or wait on a younger store
        a_older :
        assert property (@(posedge clk) disable iff (rst)
            (srch_fwd[p] || srch_wait[p]) |->
                ptr_dist(
            l3_head[p], ptr
        ) < ptr_dist(
            l3_head[p], l3_pos[p]
        ));

        // Forward only from a plain covering store with its data. The search
        // takes the S2 pass without the flush, so a store removed in the L2
        // cycle may still forward, to a load that the same flush removes.
        a_fwd_cover :
        assert property (@(posedge clk) disable iff (rst)
            srch_fwd[p] |-> ($past(flush_valid) && !valid_reg[idx]) ||
                            (plain_reg[idx] && !split_reg[idx] &&
                             !io_reg[idx] && !fault_reg[idx] && lo_ok_reg[idx] &&
                             data_ok_reg[idx] && ((l3_mask[p] & ~mask_lo_reg[idx]) == '0)));

        a_fwd_or_wait :
        assert property (@(posedge clk) disable iff (rst) !(srch_fwd[p] && srch_wait[p]));

        a_wait_data :
        assert property (@(posedge clk) disable iff (rst) srch_wait_data[p] |-> srch_wait[p]);

        // bound inside the older stores, zero without the unresolved flag
        wire [SQ_PTR_W-1:0] bound = srch_bound[p*SQ_PTR_W+:SQ_PTR_W];

        a_bound_idle :
        assert property (@(posedge clk) disable iff (rst) !srch_unres[p] |-> bound == '0);

        a_bound_range :
        assert property (@(posedge clk) disable iff (rst)
            srch_unres[p] |-> (bound <= ptr_dist(
            l3_head[p], l3_pos[p]
        )) && (srch_fwd[p] || bound != '0));

        // The flag is set exactly when an older store is unresolved at L2,
        // and a split store stays unresolved until its last pass.
        a_unres_flag :
        assert property (@(posedge clk) disable iff (rst)
            srch_unres[p] == (l3_valid[p] && l3_unres_seen[p]));

        // The bound distance is the smaller of P - U and, after a forward,
        // P - F - 1. The forward itself is checked by a_fwd_youngest.
        a_unres_bound :
        assert property (@(posedge clk) disable iff (rst)
            srch_unres[p] |-> bound == ((srch_fwd[p] && (l3_fwd_dist[p] < l3_unres_dist[p])) ?
                                        l3_fwd_dist[p] : l3_unres_dist[p]));

        a_result_needs_search :
        assert property (@(posedge clk) disable iff (rst) (srch_fwd[p] || srch_wait[p]) |-> $past(
            srch_valid[p]
        ));
    end

    // resolved only after every half translated
    a_res_halves :
    assert property (@(posedge clk) disable iff (rst)
        (res_valid && !fault_valid) |->
            (seen_lo[res_idx] || lo_now) && (!split_reg[res_idx] || seen_hi[res_idx] || hi_now));

    // the record follows the entry state, the split bit one S1 pass late
    for (genvar i = 0; i < SQ_DEPTH; i++) begin : g_record
        a_sq_record :
        assert property (@(posedge clk) disable iff (rst)
            valid_reg[i] |-> (rec_lo[i] == lo_ok_reg[i]) && (rec_hi[i] == hi_ok_reg[i]) &&
                             (rec_fault[i] == fault_reg[i]) &&
                             ((rec_cross[i] == split_reg[i]) ||
                              (s1_valid_reg && s1_new_reg && (s1_idx_reg == i) && !split_reg[i])));
    end

    a_fault_resolves :
    assert property (@(posedge clk) disable iff (rst) fault_valid |-> res_valid);

    // drain in order, committed entries only
    a_drain_committed :
    assert property (@(posedge clk) disable iff (rst)
        drn_valid |-> (head_ptr != cmt_ptr) && valid_reg[head_ptr[SQ_IDX_W-1:0]]);

    a_drain_order :
    assert property (@(posedge clk) disable iff (rst)
        (drn_valid && drain_ptr_ok) |-> head_ptr == drain_ptr);

    a_drain_writes :
    assert property (@(posedge clk) disable iff (rst)
        drn_writes |-> drn_valid && (drn_kind != `NB_DRN_BARRIER));

    a_drain_handshake :
    assert property (@(posedge clk) disable iff (rst) drain |-> drn_valid && drn_ready);

    // drain handshake held until taken
    a_drain_stable :
    assert property (@(posedge clk) disable iff (rst)
        (drn_valid && !drn_ready) |=>
            drn_valid && $stable(
        drn_line
    ) && $stable(
        drn_off
    ) && $stable(
        drn_mask
    ) && $stable(
        drn_data
    ) && $stable(
        drn_kind
    ));

    // one source for the DTLB request slot
    a_s1_one_source :
    assert property (@(posedge clk) disable iff (rst) $onehot0(
        {s0_live, s1_live && s1_more_reg, rei_live}
    ));

    a_sta_slot :
    assert property (@(posedge clk) disable iff (rst)
        (s_sta_valid && s_sta_ready) |-> !rei_live && !(s1_live && s1_more_reg));

    // no transfer accepted in reset
    a_reset_ready :
    assert property (@(posedge clk) (rst && $past(rst)) |-> !s_sta_ready && !s_std_ready);

endmodule

bind nb_lsu_store_queue nb_lsu_store_queue_chk #(
    .SQ_DEPTH(SQ_DEPTH)
) u_chk (
    .clk           (clk),
    .rst           (rst),
    .s_sta_valid   (s_sta_valid),
    .s_sta_ready   (s_sta_ready),
    .s_sta_base    (s_sta_base),
    .s_sta_offset  (s_sta_offset),
    .s_sta_sq_idx  (s_sta_sq_idx),
    .s_std_ready   (s_std_ready),
    .m_tlb_resp_hit(m_tlb_resp_hit),
    .m_tlb_resp_io (m_tlb_resp_io),
    .alloc_valid   (alloc_valid),
    .alloc_ptr     (alloc_ptr),
    .alloc_op      (alloc_op),
    .head_ptr      (head_ptr),
    .cmt_ptr       (cmt_ptr),
    .flush_valid   (flush_valid),
    .srch_valid    (srch_valid),
    .srch_line     (srch_line),
    .srch_mask     (srch_mask),
    .srch_sq_pos   (srch_sq_pos),
    .srch_fwd      (srch_fwd),
    .srch_wait     (srch_wait),
    .srch_wait_ptr (srch_wait_ptr),
    .srch_wait_data(srch_wait_data),
    .srch_unres    (srch_unres),
    .srch_bound    (srch_bound),
    .res_valid     (res_valid),
    .res_ptr       (res_ptr),
    .fault_valid   (fault_valid),
    .drn_valid     (drn_valid),
    .drn_ready     (drn_ready),
    .drn_line      (drn_line),
    .drn_off       (drn_off),
    .drn_mask      (drn_mask),
    .drn_data      (drn_data),
    .drn_kind      (drn_kind),
    .drn_writes    (drn_writes),
    .drain         (drain),
    .valid_reg     (valid_reg),
    .wrap_reg      (wrap_reg),
    .plain_reg     (plain_reg),
    .split_reg     (split_reg),
    .io_reg        (io_reg),
    .fault_reg     (fault_reg),
    .data_ok_reg   (data_ok_reg),
    .lo_ok_reg     (lo_ok_reg),
    .hi_ok_reg     (hi_ok_reg),
    .data_ok_next  (data_ok_next),
    .line_lo_reg   (line_lo_reg),
    .line_hi_reg   (line_hi_reg),
    .mask_lo_reg   (mask_lo_reg),
    .mask_hi_reg   (mask_hi_reg),
    .s0_live       (u_address_pipe.s0_live),
    .s0_op         (s0_op),
    .s0_size       (s0_size),
    .s1_live       (u_address_pipe.s1_live),
    .s1_valid_reg  (u_address_pipe.s1_valid_reg),
    .s1_new_reg    (u_address_pipe.s1_new_reg),
    .s1_idx_reg    (u_address_pipe.s1_idx_reg),
    .s1_more_reg   (u_address_pipe.s1_more_reg),
    .rei_live      (u_address_pipe.rei_live),
    .s2_valid_reg  (u_address_pipe.s2_valid_reg),
    .s2_hi_reg     (u_address_pipe.s2_hi_reg),
    .s2_idx_reg    (u_address_pipe.s2_idx_reg),
    .xl_fault      (u_address_pipe.xl_fault),
    .s2_line       (s2_line),
    .s2_hit_lo     (s2_hit_lo),
    .s2_hit_hi     (s2_hit_hi),
    .s2_fault      (s2_fault)
);
