// ============================================================================
// nb_lsu_fv_search.sv : store queue search proof harness, many groups
// ============================================================================
`include "nb_lsu_defs.vh"

// One search unit alone, with the entry state and the S2 pass left free in
// every cycle. The flag and bound are formed by a flat pass in age order from
// the head and compared with the two-stage search one cycle later.
module nb_lsu_fv_search #(
    parameter int SQ_DEPTH = 16,
    parameter int SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter int SQ_PTR_W = SQ_IDX_W + 1
) (
    input logic clk,

    // load search
    input logic                      ld_valid,
    input logic [    `NB_LINE_W-1:0] ld_line,
    input logic [`NB_LINE_BYTES-1:0] ld_mask,
    input logic [`NB_LINE_OFF_W-1:0] ld_off,
    input logic [      SQ_PTR_W-1:0] ld_pos,

    // entry state
    input logic [SQ_PTR_W-1:0] head_ptr,
    input logic [SQ_DEPTH-1:0] valid,
    input logic [SQ_DEPTH-1:0] plain,
    input logic [SQ_DEPTH-1:0] split,
    input logic [SQ_DEPTH-1:0] lo_ok,
    input logic [SQ_DEPTH-1:0] hi_ok,
    input logic [SQ_DEPTH-1:0] io,
    input logic [SQ_DEPTH-1:0] fault,
    input logic [SQ_DEPTH-1:0] resolved,
    input logic [SQ_DEPTH-1:0] data_ok_next,

    // entry fields
    input logic [    SQ_DEPTH*`NB_LINE_W-1:0] line_lo,
    input logic [    SQ_DEPTH*`NB_LINE_W-1:0] line_hi,
    input logic [SQ_DEPTH*`NB_LINE_BYTES-1:0] mask_lo,
    input logic [SQ_DEPTH*`NB_LINE_BYTES-1:0] mask_hi,

    // translation in S2
    input logic                  tlb_io,
    input logic [`NB_LINE_W-1:0] s2_line,
    input logic [  SQ_DEPTH-1:0] s2_hit_lo,
    input logic [  SQ_DEPTH-1:0] s2_hit_hi,
    input logic [  SQ_DEPTH-1:0] s2_fault,
    input logic [  SQ_DEPTH-1:0] s2_resolves
);

    localparam LINE_W = `NB_LINE_W;
    localparam BYTES = `NB_LINE_BYTES;

    // ========================================================================
    // Reset in the first cycle
    // ========================================================================
    logic rst;
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;
    assign rst = init;

    // ========================================================================
    // Entry wrap bits follow the position from the head
    // ========================================================================
    logic [SQ_PTR_W-1:0] older_n;
    logic [SQ_DEPTH-1:0] wrap;

    assign older_n = ld_pos - head_ptr;

    // Lines are one of four and masks lie in the first eight bytes, which
    // still gives every entry each outcome of its overlap and cover tests.
    always_comb begin
        assume (older_n <= SQ_PTR_W'(SQ_DEPTH));
        assume ((ld_line >> 2) == '0);
        assume ((s2_line >> 2) == '0);
        assume ((ld_mask >> 8) == '0);
        for (int i = 0; i < SQ_DEPTH; i++) begin
            assume ((line_lo[i*LINE_W+:LINE_W] >> 2) == '0);
            assume ((line_hi[i*LINE_W+:LINE_W] >> 2) == '0);
            assume ((mask_lo[i*BYTES+:BYTES] >> 8) == '0);
            assume ((mask_hi[i*BYTES+:BYTES] >> 8) == '0);
        end
        for (int i = 0; i < SQ_DEPTH; i++) begin
            logic [SQ_IDX_W-1:0] offset;
            logic [SQ_PTR_W-1:0] ptr;
            offset  = SQ_IDX_W'(i) - head_ptr[SQ_IDX_W-1:0];
            ptr     = head_ptr + {1'b0, offset};
            wrap[i] = ptr[SQ_IDX_W];
        end
    end

    // ========================================================================
    // Unit under proof
    // ========================================================================
    logic                srch_unres;
    logic [SQ_PTR_W-1:0] srch_bound;
    logic                srch_fwd;

    nb_lsu_sq_search #(
        .SQ_DEPTH(SQ_DEPTH)
    ) u_search (
        .clk            (clk),
        .rst            (rst),
        .ld_valid       (ld_valid),
        .ld_line        (ld_line),
        .ld_mask        (ld_mask),
        .ld_off         (ld_off),
        .ld_pos         (ld_pos),
        .srch_fwd       (srch_fwd),
        .srch_data      (),
        .srch_wait      (),
        .srch_wait_ptr  (),
        .srch_wait_data (),
        .srch_unres     (srch_unres),
        .srch_unres_ssit(),
        .srch_bound     (srch_bound),
        .head_ptr       (head_ptr),
        .valid          (valid),
        .wrap           (wrap),
        .plain          (plain),
        .split          (split),
        .lo_ok          (lo_ok),
        .hi_ok          (hi_ok),
        .io             (io),
        .fault          (fault),
        .resolved       (resolved),
        .data_ok_next   (data_ok_next),
        .line_lo        (line_lo),
        .line_hi        (line_hi),
        .mask_lo        (mask_lo),
        .mask_hi        (mask_hi),
        .va_off         ('0),
        .data_next      ('0),
        .ssit           ('0),
        .m_tlb_resp_io  (tlb_io),
        .s2_line        (s2_line),
        .s2_hit_lo      (s2_hit_lo),
        .s2_hit_hi      (s2_hit_hi),
        .s2_fault       (s2_fault),
        .s2_resolves    (s2_resolves)
    );

    // ========================================================================
    // Expected flag and bound, in age order from the head
    // ========================================================================
    logic                unres;
    logic                fwd;
    logic [SQ_PTR_W-1:0] bound;

    always_comb begin
        logic [SQ_PTR_W-1:0] oldest;
        logic [SQ_PTR_W-1:0] youngest;
        logic                found;
        logic                covers;
        logic                kind;
        logic [SQ_PTR_W-1:0] unres_dist;
        logic [SQ_PTR_W-1:0] fwd_dist;
        unres    = 1'b0;
        found    = 1'b0;
        oldest   = '0;
        youngest = '0;
        covers   = 1'b0;
        kind     = 1'b0;
        fwd      = 1'b0;
        for (int k = SQ_DEPTH - 1; k >= 0; k--) begin
            logic [SQ_IDX_W-1:0] e;
            logic                older;
            logic                lo_hit;
            logic                hi_hit;
            e      = SQ_IDX_W'(head_ptr[SQ_IDX_W-1:0] + k);
            older  = valid[e] && (k < older_n);
            lo_hit = ((lo_ok[e] && (line_lo[e*LINE_W+:LINE_W] == ld_line)) ||
                      (s2_hit_lo[e] && (s2_line == ld_line))) &&
                     |(mask_lo[e*BYTES+:BYTES] & ld_mask);
            hi_hit = ((hi_ok[e] && (line_hi[e*LINE_W+:LINE_W] == ld_line)) ||
                      (s2_hit_hi[e] && (s2_line == ld_line))) &&
                     |(mask_hi[e*BYTES+:BYTES] & ld_mask);
            if (older && !resolved[e] && !s2_resolves[e]) begin
                unres  = 1'b1;
                oldest = SQ_PTR_W'(k);
            end
            if (older && !fault[e] && !s2_fault[e] && (lo_hit || hi_hit) && !found) begin
                found    = 1'b1;
                youngest = SQ_PTR_W'(k);
                covers   = (ld_mask & ~mask_lo[e*BYTES+:BYTES]) == '0;
                kind     = plain[e] && !split[e] && !io[e] && !(s2_hit_lo[e] && tlb_io);
                fwd      = covers && kind && data_ok_next[e];
            end
        end
        unres_dist = older_n - oldest;
        fwd_dist   = older_n - youngest - SQ_PTR_W'(1);
        if (!unres) bound = '0;
        else if (fwd && (fwd_dist < unres_dist)) bound = fwd_dist;
        else bound = unres_dist;
    end

    logic                exp_valid;
    logic                exp_unres;
    logic                exp_fwd;
    logic [SQ_PTR_W-1:0] exp_bound;

    always_ff @(posedge clk) begin
        if (rst) begin
            exp_valid <= 1'b0;
        end else begin
            exp_valid <= ld_valid;
        end
        exp_unres <= unres;
        exp_fwd   <= fwd;
        exp_bound <= bound;
    end

    // ========================================================================
    // Property: flag, forward and bound of the search
    // ========================================================================
    always_comb begin
        if (!rst) begin
            assert (srch_unres == (exp_valid && exp_unres));
            assert (srch_fwd == (exp_valid && exp_fwd));
            assert (srch_bound == (exp_valid ? exp_bound : '0));
        end
    end

endmodule
