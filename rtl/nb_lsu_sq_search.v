// ============================================================================
// nb_lsu_sq_search.v : two-stage store queue search of one load pipe
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_sq_search #(
    parameter SQ_DEPTH = 64,
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input wire clk,
    input wire rst,

    // load search: request in L2, result in L3
    input  wire                      ld_valid,
    input  wire [    `NB_LINE_W-1:0] ld_line,
    input  wire [`NB_LINE_BYTES-1:0] ld_mask,
    // verilator lint_off UNUSEDSIGNAL
    // A covering store is at most seven bytes below the load, so only the
    // offset within a doubleword sets the forward shift.
    input  wire [`NB_LINE_OFF_W-1:0] ld_off,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [      SQ_PTR_W-1:0] ld_pos,
    output wire                      srch_fwd,
    output wire [      `NB_XLEN-1:0] srch_data,
    output wire                      srch_wait,
    output wire [      SQ_PTR_W-1:0] srch_wait_ptr,
    output wire                      srch_wait_data,
    output wire                      srch_unres,
    output wire [`NB_SSIT_IDX_W-1:0] srch_unres_ssit,
    output wire [      SQ_PTR_W-1:0] srch_bound,

    // entry state
    input wire [SQ_PTR_W-1:0] head_ptr,
    input wire [SQ_DEPTH-1:0] valid,
    input wire [SQ_DEPTH-1:0] wrap,
    input wire [SQ_DEPTH-1:0] plain,
    input wire [SQ_DEPTH-1:0] split,
    input wire [SQ_DEPTH-1:0] lo_ok,
    input wire [SQ_DEPTH-1:0] hi_ok,
    input wire [SQ_DEPTH-1:0] io,
    input wire [SQ_DEPTH-1:0] fault,
    input wire [SQ_DEPTH-1:0] resolved,
    input wire [SQ_DEPTH-1:0] data_ok_next,

    // entry fields, one slice per entry
    input wire [    SQ_DEPTH*`NB_LINE_W-1:0] line_lo,
    input wire [    SQ_DEPTH*`NB_LINE_W-1:0] line_hi,
    input wire [SQ_DEPTH*`NB_LINE_BYTES-1:0] mask_lo,
    input wire [SQ_DEPTH*`NB_LINE_BYTES-1:0] mask_hi,
    // verilator lint_off UNUSEDSIGNAL
    input wire [SQ_DEPTH*`NB_LINE_OFF_W-1:0] va_off,
    // verilator lint_on UNUSEDSIGNAL
    input wire [      SQ_DEPTH*`NB_XLEN-1:0] data_next,
    input wire [SQ_DEPTH*`NB_SSIT_IDX_W-1:0] ssit,

    // translation in S2 of the store-address pipe
    input wire                  m_tlb_resp_io,
    input wire [`NB_LINE_W-1:0] s2_line,
    input wire [  SQ_DEPTH-1:0] s2_hit_lo,
    input wire [  SQ_DEPTH-1:0] s2_hit_hi,
    input wire [  SQ_DEPTH-1:0] s2_fault,
    input wire [  SQ_DEPTH-1:0] s2_resolves
);

    // ========================================================================
    // Parameters
    // ========================================================================
    localparam XLEN = `NB_XLEN;
    localparam SSIT_W = `NB_SSIT_IDX_W;
    localparam LINE_W = `NB_LINE_W;
    localparam OFF_W = `NB_LINE_OFF_W;
    localparam LINE_BYTES = `NB_LINE_BYTES;

    localparam GROUP = 8;
    localparam GROUP_W = 3;
    localparam NUM_GROUPS = (SQ_DEPTH + GROUP - 1) / GROUP;
    localparam NUM_SLOTS = NUM_GROUPS * GROUP;

    localparam [SQ_PTR_W-1:0] DEPTH_PTR = SQ_DEPTH[SQ_PTR_W-1:0];

    // entry inside [lo, hi) in circular order, with hi at most a queue ahead
    function automatic in_range;
        input [SQ_PTR_W-1:0] lo;
        input [SQ_PTR_W-1:0] hi;
        input integer idx;
        reg above_lo;
        reg below_hi;
        begin
            above_lo = (idx >= lo[SQ_IDX_W-1:0]);
            below_hi = (idx < hi[SQ_IDX_W-1:0]);
            if (lo[SQ_IDX_W] == hi[SQ_IDX_W]) in_range = above_lo & below_hi;
            else in_range = above_lo | below_hi;
        end
    endfunction

    // entries from an older pointer up to a younger one, at most a queue apart
    function automatic [SQ_PTR_W-1:0] ptr_dist;
        input [SQ_PTR_W-1:0] from;
        input [SQ_PTR_W-1:0] to;
        reg [SQ_PTR_W-1:0] diff;
        begin
            diff = {1'b0, to[SQ_IDX_W-1:0]} - {1'b0, from[SQ_IDX_W-1:0]};
            if (from[SQ_IDX_W] != to[SQ_IDX_W]) diff = diff + DEPTH_PTR;
            ptr_dist = diff;
        end
    endfunction

    wire s2_line_eq;

    assign s2_line_eq = (s2_line == ld_line);

    // ========================================================================
    // Stage 1 (L2): overlap against every entry
    // ========================================================================
    reg [NUM_SLOTS-1:0] older;
    reg [NUM_SLOTS-1:0] below_pos;
    reg [NUM_SLOTS-1:0] overlap;
    reg [NUM_SLOTS-1:0] unres;
    reg [NUM_SLOTS-1:0] covered;
    reg [NUM_SLOTS-1:0] fwd_kind;

    always @* begin : b_overlap
        integer mi;

        older     = {NUM_SLOTS{1'b0}};
        below_pos = {NUM_SLOTS{1'b0}};
        overlap   = {NUM_SLOTS{1'b0}};
        unres     = {NUM_SLOTS{1'b0}};
        covered   = {NUM_SLOTS{1'b0}};
        fwd_kind  = {NUM_SLOTS{1'b0}};
        for (mi = 0; mi < SQ_DEPTH; mi = mi + 1) begin
            older[mi]     = valid[mi] & in_range(head_ptr, ld_pos, mi);
            below_pos[mi] = (mi < ld_pos[SQ_IDX_W-1:0]);
            overlap[mi]   = older[mi] & ~fault[mi] & ~s2_fault[mi] &
                            ((((lo_ok[mi] & (line_lo[mi*LINE_W+:LINE_W] == ld_line)) |
                               (s2_hit_lo[mi] & s2_line_eq)) &
                              (|(mask_lo[mi*LINE_BYTES+:LINE_BYTES] & ld_mask))) |
                             (((hi_ok[mi] & (line_hi[mi*LINE_W+:LINE_W] == ld_line)) |
                               (s2_hit_hi[mi] & s2_line_eq)) &
                              (|(mask_hi[mi*LINE_BYTES+:LINE_BYTES] & ld_mask))));
            unres[mi]     = older[mi] & ~resolved[mi] & ~s2_resolves[mi];
            covered[mi]   = ~|(ld_mask & ~mask_lo[mi*LINE_BYTES+:LINE_BYTES]);
            fwd_kind[mi]  = plain[mi] & ~split[mi] & ~io[mi] &
                            ~(s2_hit_lo[mi] & m_tlb_resp_io);
        end
    end

    // ========================================================================
    // Stage 1 (L2): youngest older candidate within each group
    // ========================================================================
    reg [NUM_GROUPS-1:0] grp_valid_reg;
    reg [NUM_GROUPS-1:0] grp_below_reg;
    reg [NUM_GROUPS-1:0] grp_cover_reg;
    reg [NUM_GROUPS-1:0] grp_kind_reg;
    reg [NUM_GROUPS-1:0] grp_data_ok_reg;
    reg [  SQ_PTR_W-1:0] grp_ptr_reg     [0:NUM_GROUPS-1];
    reg [   GROUP_W-1:0] grp_shift_reg   [0:NUM_GROUPS-1];
    reg [      XLEN-1:0] grp_data_reg    [0:NUM_GROUPS-1];
    reg [NUM_GROUPS-1:0] unr_valid_reg;
    reg [NUM_GROUPS-1:0] unr_below_reg;
    reg [    SSIT_W-1:0] unr_ssit_reg    [0:NUM_GROUPS-1];
    reg [NUM_GROUPS-1:0] unr_above_reg;
    reg [  SQ_PTR_W-1:0] unr_oldest_reg  [0:NUM_GROUPS-1];
    reg                  l3_valid_reg;
    reg [  SQ_PTR_W-1:0] l3_pos_reg;

    genvar gg;
    generate
        for (gg = 0; gg < NUM_GROUPS; gg = gg + 1) begin : g_group
            wire [   GROUP-1:0] m_all;
            wire [   GROUP-1:0] m_below;
            wire [   GROUP-1:0] m_pick;
            wire [   GROUP-1:0] u_all;
            wire [   GROUP-1:0] u_below;
            wire [   GROUP-1:0] u_pick;
            wire [   GROUP-1:0] o_above;
            wire [   GROUP-1:0] o_pick;

            reg  [   GROUP-1:0] m_one;
            reg  [   GROUP-1:0] u_one;
            reg  [   GROUP-1:0] o_one;
            reg                 win_cover;
            reg                 win_kind;
            reg                 win_data_ok;
            reg  [SQ_PTR_W-1:0] win_ptr;
            reg  [ GROUP_W-1:0] win_shift;
            reg  [    XLEN-1:0] win_data;
            reg  [  SSIT_W-1:0] win_ssit;
            reg  [SQ_PTR_W-1:0] win_oldest;

            assign m_all   = overlap[gg*GROUP+:GROUP];
            assign m_below = m_all & below_pos[gg*GROUP+:GROUP];
            assign m_pick  = (|m_below) ? m_below : m_all;
            assign u_all   = unres[gg*GROUP+:GROUP];
            assign u_below = u_all & below_pos[gg*GROUP+:GROUP];
            assign u_pick  = (|u_below) ? u_below : u_all;

            // oldest unresolved is the lowest index at or above ld_pos first
            assign o_above = u_all & ~below_pos[gg*GROUP+:GROUP];
            assign o_pick  = (|o_above) ? o_above : u_all;

            // youngest is the highest index on the same side of ld_pos
            always @* begin : b_group_pick
                integer gj;
                integer ge;

                m_one       = {GROUP{1'b0}};
                u_one       = {GROUP{1'b0}};
                win_cover   = 1'b0;
                win_kind    = 1'b0;
                win_data_ok = 1'b0;
                win_ptr     = {SQ_PTR_W{1'b0}};
                win_shift   = {GROUP_W{1'b0}};
                win_data    = {XLEN{1'b0}};
                win_ssit    = {SSIT_W{1'b0}};
                o_one       = {GROUP{1'b0}};
                win_oldest  = {SQ_PTR_W{1'b0}};
                for (gj = 0; gj < GROUP; gj = gj + 1) begin
                    m_one[gj] = m_pick[gj] & ~(|(m_pick >> (gj + 1)));
                    u_one[gj] = u_pick[gj] & ~(|(u_pick >> (gj + 1)));
                    o_one[gj] = o_pick[gj] & ~(|(o_pick & ~({GROUP{1'b1}} << gj)));
                    ge        = gg * GROUP + gj;
                    if (ge < SQ_DEPTH) begin
                        win_cover   = win_cover | (m_one[gj] & covered[ge]);
                        win_kind    = win_kind | (m_one[gj] & fwd_kind[ge]);
                        win_data_ok = win_data_ok | (m_one[gj] & data_ok_next[ge]);
                        win_ptr     = win_ptr | ({SQ_PTR_W{m_one[gj]}} &
                                                 {wrap[ge], ge[SQ_IDX_W-1:0]});
                        win_shift   = win_shift | ({GROUP_W{m_one[gj]}} &
                                                   (ld_off[GROUP_W-1:0] -
                                                    va_off[ge*OFF_W+:GROUP_W]));
                        win_data    = win_data | ({XLEN{m_one[gj]}} & data_next[ge*XLEN+:XLEN]);
                        win_ssit    = win_ssit | ({SSIT_W{u_one[gj]}} & ssit[ge*SSIT_W+:SSIT_W]);
                        win_oldest  = win_oldest | ({SQ_PTR_W{o_one[gj]}} &
                                                    {wrap[ge], ge[SQ_IDX_W-1:0]});
                    end
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    grp_valid_reg[gg] <= 1'b0;
                    unr_valid_reg[gg] <= 1'b0;
                end else begin
                    grp_valid_reg[gg] <= |m_all;
                    unr_valid_reg[gg] <= |u_all;
                end
                grp_below_reg[gg]   <= |m_below;
                grp_cover_reg[gg]   <= win_cover;
                grp_kind_reg[gg]    <= win_kind;
                grp_data_ok_reg[gg] <= win_data_ok;
                grp_ptr_reg[gg]     <= win_ptr;
                grp_shift_reg[gg]   <= win_shift;
                grp_data_reg[gg]    <= win_data;
                unr_below_reg[gg]   <= |u_below;
                unr_ssit_reg[gg]    <= win_ssit;
                unr_above_reg[gg]   <= |o_above;
                unr_oldest_reg[gg]  <= win_oldest;
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            l3_valid_reg <= 1'b0;
        end else begin
            l3_valid_reg <= ld_valid;
        end
        l3_pos_reg <= ld_pos;
    end

    // ========================================================================
    // Stage 2 (L3): youngest of the group winners
    // ========================================================================
    wire [NUM_GROUPS-1:0] g_below;
    wire [NUM_GROUPS-1:0] g_pick;
    wire [NUM_GROUPS-1:0] v_below;
    wire [NUM_GROUPS-1:0] v_pick;
    wire [NUM_GROUPS-1:0] o_above;
    wire [NUM_GROUPS-1:0] o_pick;
    wire                  found;
    wire                  usable;

    assign g_below = grp_valid_reg & grp_below_reg;
    assign g_pick  = (|g_below) ? g_below : grp_valid_reg;
    assign v_below = unr_valid_reg & unr_below_reg;
    assign v_pick  = (|v_below) ? v_below : unr_valid_reg;
    assign o_above = unr_valid_reg & unr_above_reg;
    assign o_pick  = (|o_above) ? o_above : unr_valid_reg;

    reg [NUM_GROUPS-1:0] g_one;
    reg [NUM_GROUPS-1:0] v_one;
    reg [NUM_GROUPS-1:0] o_one;
    reg                  fin_cover;
    reg                  fin_kind;
    reg                  fin_data_ok;
    reg [  SQ_PTR_W-1:0] fin_ptr;
    reg [   GROUP_W-1:0] fin_shift;
    reg [      XLEN-1:0] fin_data;
    reg [    SSIT_W-1:0] fin_ssit;
    reg [  SQ_PTR_W-1:0] fin_oldest;

    always @* begin : b_final_pick
        integer fj;

        fin_cover   = 1'b0;
        fin_kind    = 1'b0;
        fin_data_ok = 1'b0;
        fin_ptr     = {SQ_PTR_W{1'b0}};
        fin_shift   = {GROUP_W{1'b0}};
        fin_data    = {XLEN{1'b0}};
        fin_ssit    = {SSIT_W{1'b0}};
        fin_oldest  = {SQ_PTR_W{1'b0}};
        for (fj = 0; fj < NUM_GROUPS; fj = fj + 1) begin
            g_one[fj]   = g_pick[fj] & ~(|(g_pick >> (fj + 1)));
            v_one[fj]   = v_pick[fj] & ~(|(v_pick >> (fj + 1)));
            o_one[fj]   = o_pick[fj] & ~(|(o_pick & ~({NUM_GROUPS{1'b1}} << fj)));
            fin_cover   = fin_cover | (g_one[fj] & grp_cover_reg[fj]);
            fin_kind    = fin_kind | (g_one[fj] & grp_kind_reg[fj]);
            fin_data_ok = fin_data_ok | (g_one[fj] & grp_data_ok_reg[fj]);
            fin_ptr     = fin_ptr | ({SQ_PTR_W{g_one[fj]}} & grp_ptr_reg[fj]);
            fin_shift   = fin_shift | ({GROUP_W{g_one[fj]}} & grp_shift_reg[fj]);
            fin_data    = fin_data | ({XLEN{g_one[fj]}} & grp_data_reg[fj]);
            fin_ssit    = fin_ssit | ({SSIT_W{v_one[fj]}} & unr_ssit_reg[fj]);
            fin_oldest  = fin_oldest | ({SQ_PTR_W{o_one[fj]}} & unr_oldest_reg[fj]);
        end
    end

    // ========================================================================
    // Stage 2 (L3): bound distance
    // ========================================================================
    // The bound is the later of the store after the forwarding store and the
    // oldest older unresolved store, so the distance is the smaller one.
    wire [SQ_PTR_W-1:0] unres_dist;
    wire [SQ_PTR_W-1:0] fwd_dist;
    wire [SQ_PTR_W-1:0] bound_dist;

    assign unres_dist = ptr_dist(fin_oldest, l3_pos_reg);
    assign fwd_dist   = ptr_dist(fin_ptr, l3_pos_reg) - {{(SQ_PTR_W - 1) {1'b0}}, 1'b1};
    assign bound_dist = (srch_fwd & (fwd_dist < unres_dist)) ? fwd_dist : unres_dist;

    assign found           = l3_valid_reg & (|grp_valid_reg);
    assign usable          = fin_cover & fin_kind & fin_data_ok;

    assign srch_fwd        = found & usable;
    assign srch_wait       = found & ~usable;
    assign srch_wait_data  = found & fin_cover & fin_kind & ~fin_data_ok;
    assign srch_wait_ptr   = fin_ptr;
    assign srch_data       = fin_data >> {fin_shift, 3'b000};
    assign srch_unres      = l3_valid_reg & (|unr_valid_reg);
    assign srch_unres_ssit = fin_ssit;
    assign srch_bound      = srch_unres ? bound_dist : {SQ_PTR_W{1'b0}};

endmodule
