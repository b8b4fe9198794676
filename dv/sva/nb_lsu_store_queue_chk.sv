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
    input logic                        s_std_ready,
    input logic                        m_tlb_resp_hit,
    input logic [                 3:0] alloc_valid,
    input logic [      4*SQ_PTR_W-1:0] alloc_ptr,
    input logic [        SQ_PTR_W-1:0] head_ptr,
    input logic [        SQ_PTR_W-1:0] cmt_ptr,
    input logic                        flush_valid,
    input logic [                 1:0] srch_valid,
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
    input logic [      SQ_DEPTH-1:0] plain_reg,
    input logic [      SQ_DEPTH-1:0] split_reg,
    input logic [      SQ_DEPTH-1:0] io_reg,
    input logic [      SQ_DEPTH-1:0] fault_reg,
    input logic [      SQ_DEPTH-1:0] data_ok_reg,
    input logic [      SQ_DEPTH-1:0] lo_ok_reg,
    input logic [`NB_LINE_BYTES-1:0] mask_lo_reg[SQ_DEPTH],

    // store-address pipe
    input logic                s0_live,
    input logic                s1_live,
    input logic                s1_more_reg,
    input logic                rei_live,
    input logic                s2_valid_reg,
    input logic                s2_hi_reg,
    input logic [SQ_IDX_W-1:0] s2_idx_reg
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
    .s_std_ready   (s_std_ready),
    .m_tlb_resp_hit(m_tlb_resp_hit),
    .alloc_valid   (alloc_valid),
    .alloc_ptr     (alloc_ptr),
    .head_ptr      (head_ptr),
    .cmt_ptr       (cmt_ptr),
    .flush_valid   (flush_valid),
    .srch_valid    (srch_valid),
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
    .plain_reg     (plain_reg),
    .split_reg     (split_reg),
    .io_reg        (io_reg),
    .fault_reg     (fault_reg),
    .data_ok_reg   (data_ok_reg),
    .lo_ok_reg     (lo_ok_reg),
    .mask_lo_reg   (mask_lo_reg),
    .s0_live       (u_address_pipe.s0_live),
    .s1_live       (u_address_pipe.s1_live),
    .s1_more_reg   (u_address_pipe.s1_more_reg),
    .rei_live      (u_address_pipe.rei_live),
    .s2_valid_reg  (u_address_pipe.s2_valid_reg),
    .s2_hi_reg     (u_address_pipe.s2_hi_reg),
    .s2_idx_reg    (u_address_pipe.s2_idx_reg)
);
