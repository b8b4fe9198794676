// ============================================================================
// nb_lsu_sq_address_pipe.v : store-address pipe and DTLB re-issue
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_sq_address_pipe #(
    parameter SQ_DEPTH = 64,
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input wire clk,
    input wire rst,

    // store-address issue port
    input  wire                 s_sta_valid,
    output wire                 s_sta_ready,
    input  wire [`NB_TAG_W-1:0] s_sta_tag,
    input  wire [ SQ_IDX_W-1:0] s_sta_sq_idx,
    input  wire [ `NB_XLEN-1:0] s_sta_base,
    input  wire [ `NB_XLEN-1:0] s_sta_offset,
    output wire                 s_std_ready,

    // DTLB port
    output wire                       m_tlb_req_valid,
    output wire [       `NB_VA_W-1:0] m_tlb_req_vaddr,
    output wire                       m_tlb_req_store,
    input  wire                       m_tlb_resp_hit,
    // verilator lint_off UNUSEDSIGNAL
    // The line offset of a store is taken from its VA, so the low PA bits
    // are not used.
    input  wire [       `NB_PA_W-1:0] m_tlb_resp_paddr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`NB_TLB_FAULT_W-1:0] m_tlb_resp_fault,
    input  wire                       m_tlb_resp_io,

    // flush
    input wire [ SQ_IDX_W-1:0] head_idx,
    input wire [`NB_TAG_W-1:0] head_tag,
    input wire                 flush_valid,
    input wire [`NB_TAG_W-1:0] flush_tag,

    // issuing and re-issued entries
    input  wire [  `NB_OP_W-1:0] s0_op,
    input  wire [`NB_SIZE_W-1:0] s0_size,
    output wire [  SQ_IDX_W-1:0] rei_idx,
    input  wire [ `NB_TAG_W-1:0] rei_tag,
    input  wire [  `NB_VA_W-1:0] rei_va_lo,

    // entry state
    input wire [SQ_DEPTH-1:0] valid,
    input wire [SQ_DEPTH-1:0] wrap,
    input wire [SQ_DEPTH-1:0] split,
    input wire [SQ_DEPTH-1:0] lo_ok,
    input wire [SQ_DEPTH-1:0] hi_ok,
    input wire [SQ_DEPTH-1:0] lo_park,
    input wire [SQ_DEPTH-1:0] hi_park,
    input wire [SQ_DEPTH-1:0] lo_wake,
    input wire [SQ_DEPTH-1:0] hi_wake,
    input wire [SQ_DEPTH-1:0] fault,
    input wire [SQ_DEPTH-1:0] resolved,
    input wire [SQ_DEPTH-1:0] atomic,

    // re-issue taken
    output wire                rei_next,
    output reg  [SQ_DEPTH-1:0] rei_one,
    output reg  [SQ_DEPTH-1:0] rei_lo_cand,

    // VA write in S1
    output wire                      s1_write,
    output wire [      SQ_IDX_W-1:0] s1_idx,
    output wire                      s1_split,
    output wire [      `NB_VA_W-1:0] s1_va,
    output wire [`NB_LINE_BYTES-1:0] s1_mask_lo,
    output wire [`NB_LINE_BYTES-1:0] s1_mask_hi,

    // translation in S2
    output wire [`NB_LINE_W-1:0] s2_line,
    output reg  [  SQ_DEPTH-1:0] s2_hit_lo,
    output reg  [  SQ_DEPTH-1:0] s2_hit_hi,
    output reg  [  SQ_DEPTH-1:0] s2_fault,
    output reg  [  SQ_DEPTH-1:0] s2_defer,
    output reg  [  SQ_DEPTH-1:0] s2_miss_lo,
    output reg  [  SQ_DEPTH-1:0] s2_miss_hi,
    output reg  [  SQ_DEPTH-1:0] s2_resolves,

    // events
    output wire                   res_valid,
    output wire [   SQ_PTR_W-1:0] res_ptr,
    output wire                   fault_valid,
    output wire [  `NB_TAG_W-1:0] fault_tag,
    output wire [`NB_CAUSE_W-1:0] fault_cause,
    output wire [   `NB_VA_W-1:0] fault_vaddr
);

    // ========================================================================
    // Parameters
    // ========================================================================
    localparam VA_W = `NB_VA_W;
    localparam PA_W = `NB_PA_W;
    localparam TAG_W = `NB_TAG_W;
    localparam OFF_W = `NB_LINE_OFF_W;
    localparam LINE_BYTES = `NB_LINE_BYTES;
    localparam CAUSE_W = `NB_CAUSE_W;
    localparam CANON_MSB = 47;

    // tag at or after the flush tag, ages counted from the head tag
    function automatic younger_eq;
        input [TAG_W-1:0] tag;
        input [TAG_W-1:0] ref_tag;
        input [TAG_W-1:0] base_tag;
        begin
            younger_eq = ((tag - base_tag) >= (ref_tag - base_tag));
        end
    endfunction

    // ========================================================================
    // Store-address pipe, S0: issue and address checks
    // ========================================================================
    reg                   sta_ready_reg;
    reg                   std_ready_reg;

    wire                  s0_fire;
    wire                  s0_live;
    wire                  s0_atomic;
    wire                  s0_cross;
    wire [      VA_W-1:0] s0_sum;
    wire                  s0_line_cross;
    wire [LINE_BYTES-1:0] s0_mask_lo;
    wire [LINE_BYTES-1:0] s0_mask_hi;
    wire                  s0_misaligned;

    // translation stage of the same unit, used in S2
    reg                   s2_valid_reg;
    reg                   s2_hi_reg;
    reg  [  SQ_IDX_W-1:0] s2_idx_reg;
    reg  [     TAG_W-1:0] s2_tag_reg;
    reg  [      VA_W-1:0] s2_va_reg;
    reg                   s2_misaligned_reg;
    reg                   s2_noncanon_reg;
    wire                  s2_atomic;
    wire                  xl_fault;
    wire [   CAUSE_W-1:0] xl_cause;

    // S1 forms the second-half address and checks the canonical form of
    // every request, re-issues included, so these two add-stage results are
    // not used here. The address itself comes from the prefix adder below.
    // verilator lint_off UNUSEDSIGNAL
    wire [      VA_W-1:0] s0_va;
    wire [      VA_W-1:0] s0_va_hi;
    wire                  s0_noncanon;
    // verilator lint_on UNUSEDSIGNAL

    nb_lsu_agu u_agu (
        .base         (s_sta_base),
        .offset       (s_sta_offset),
        .size         (s0_size),
        .atomic       (s0_atomic),
        .store        (1'b1),
        .va           (s0_va),
        .va_hi        (s0_va_hi),
        .line_cross   (s0_line_cross),
        .mask_lo      (s0_mask_lo),
        .mask_hi      (s0_mask_hi),
        .misaligned   (s0_misaligned),
        .noncanon     (s0_noncanon),
        .xl_store     (1'b1),
        .xl_atomic    (s2_atomic),
        .xl_misaligned(s2_misaligned_reg),
        .xl_noncanon  (s2_noncanon_reg),
        .tlb_hit      (m_tlb_resp_hit),
        .tlb_fault    (m_tlb_resp_fault),
        .tlb_io       (m_tlb_resp_io),
        .xl_fault     (xl_fault),
        .xl_cause     (xl_cause)
    );

    // ========================================================================
    // Store-address pipe, S0: address add
    // ========================================================================
    // The add is written out as a Kogge-Stone prefix tree. Synthesis maps a
    // plain add here to a ripple chain that misses the S0 budget after the
    // input delay of the issue port.
    localparam SUM_LEVELS = $clog2(VA_W);

    wire [(SUM_LEVELS+1)*VA_W-1:0] sum_gen;
    wire [(SUM_LEVELS+1)*VA_W-1:0] sum_prop;
    wire [              VA_W-1:0] sum_half;
    wire [              VA_W-1:0] sum_carry;

    assign sum_gen[0+:VA_W]  = s_sta_base[VA_W-1:0] & s_sta_offset[VA_W-1:0];
    assign sum_prop[0+:VA_W] = s_sta_base[VA_W-1:0] ^ s_sta_offset[VA_W-1:0];

    genvar lv;
    genvar bt;
    generate
        for (lv = 0; lv < SUM_LEVELS; lv = lv + 1) begin : g_sum_level
            for (bt = 0; bt < VA_W; bt = bt + 1) begin : g_sum_bit
                if (bt >= (1 << lv)) begin : g_merge
                    assign sum_gen[(lv+1)*VA_W+bt]  = sum_gen[lv*VA_W+bt] |
                                                      (sum_prop[lv*VA_W+bt] &
                                                       sum_gen[lv*VA_W+bt-(1<<lv)]);
                    assign sum_prop[(lv+1)*VA_W+bt] = sum_prop[lv*VA_W+bt] &
                                                      sum_prop[lv*VA_W+bt-(1<<lv)];
                end else begin : g_pass
                    assign sum_gen[(lv+1)*VA_W+bt]  = sum_gen[lv*VA_W+bt];
                    assign sum_prop[(lv+1)*VA_W+bt] = sum_prop[lv*VA_W+bt];
                end
            end
        end
    endgenerate

    assign sum_half  = sum_prop[0+:VA_W];
    assign sum_carry = {sum_gen[SUM_LEVELS*VA_W+:VA_W-1], 1'b0};
    assign s0_sum    = sum_half ^ sum_carry;

    assign s0_fire   = s_sta_valid & sta_ready_reg;
    assign s0_live   = s0_fire & ~(flush_valid & younger_eq(s_sta_tag, flush_tag, head_tag));
    assign s0_atomic = (s0_op == `NB_OP_SC) | (s0_op == `NB_OP_AMO);
    assign s2_atomic = atomic[s2_idx_reg];

    // a misaligned atomic faults on its first half and is never split
    assign s0_cross  = s0_line_cross & ~s0_misaligned;

    // ========================================================================
    // Re-issue of stores parked on a DTLB miss
    // ========================================================================
    reg [SQ_DEPTH-1:0] rei_cand;
    reg [SQ_DEPTH-1:0] rei_upper;
    reg [SQ_IDX_W-1:0] rei_pick;
    reg                rei_pick_hi;

    reg                rei_valid_reg;
    reg                rei_hi_reg;
    reg [SQ_IDX_W-1:0] rei_idx_reg;

    // oldest candidate from the head first, as a one-hot vector
    always @* begin : b_rei_pick
        integer                ri;
        reg                    seen_upper;
        reg                    seen_any;
        reg     [SQ_DEPTH-1:0] first_upper;
        reg     [SQ_DEPTH-1:0] first_any;

        seen_upper = 1'b0;
        seen_any   = 1'b0;
        for (ri = 0; ri < SQ_DEPTH; ri = ri + 1) begin
            rei_lo_cand[ri] = lo_park[ri] & lo_wake[ri];
            rei_cand[ri]    = valid[ri] & ~fault[ri] &
                              (rei_lo_cand[ri] |
                               (hi_park[ri] & hi_wake[ri] & lo_ok[ri]));
            rei_upper[ri]   = rei_cand[ri] & (ri >= head_idx);
            first_upper[ri] = rei_upper[ri] & ~seen_upper;
            first_any[ri]   = rei_cand[ri] & ~seen_any;
            seen_upper      = seen_upper | rei_upper[ri];
            seen_any        = seen_any | rei_cand[ri];
        end
        rei_one     = seen_upper ? first_upper : first_any;
        rei_pick    = {SQ_IDX_W{1'b0}};
        rei_pick_hi = 1'b0;
        for (ri = 0; ri < SQ_DEPTH; ri = ri + 1) begin
            rei_pick    = rei_pick | ({SQ_IDX_W{rei_one[ri]}} & ri[SQ_IDX_W-1:0]);
            rei_pick_hi = rei_pick_hi | (rei_one[ri] & ~rei_lo_cand[ri]);
        end
    end

    // Plan a re-issue a cycle ahead, so the registered ready can fall in the
    // cycle whose S0 would otherwise collide with it in S1.
    assign rei_next = (|rei_cand) & ~flush_valid & ~(s0_fire & s0_cross);

    always @(posedge clk) begin
        if (rst) begin
            rei_valid_reg <= 1'b0;
        end else begin
            rei_valid_reg <= rei_next;
        end
        rei_hi_reg  <= rei_pick_hi;
        rei_idx_reg <= rei_pick;
    end

    wire            rei_live;
    wire [VA_W-1:0] rei_va_hi;

    assign rei_idx   = rei_idx_reg;
    assign rei_live  = rei_valid_reg &
                       ~(flush_valid & younger_eq(rei_tag, flush_tag, head_tag));
    assign rei_va_hi = {rei_va_lo[VA_W-1:OFF_W] + 1'b1, {OFF_W{1'b0}}};

    // ========================================================================
    // Issue ready
    // ========================================================================
    always @(posedge clk) begin
        if (rst) begin
            sta_ready_reg <= 1'b0;
            std_ready_reg <= 1'b0;
        end else begin
            sta_ready_reg <= ~(s0_fire & s0_cross) & ~rei_next;
            std_ready_reg <= 1'b1;
        end
    end

    // Ready falls in the first reset cycle too, so no transfer is taken while
    // the queue behind the port is being reset
    assign s_sta_ready = sta_ready_reg & ~rst;
    assign s_std_ready = std_ready_reg & ~rst;

    // ========================================================================
    // Store-address pipe, S1: DTLB request and VA write
    // ========================================================================
    reg                   s1_valid_reg;
    reg                   s1_hi_reg;
    reg                   s1_more_reg;
    reg  [  SQ_IDX_W-1:0] s1_idx_reg;
    reg  [     TAG_W-1:0] s1_tag_reg;
    reg  [      VA_W-1:0] s1_sum_reg;
    reg  [      VA_W-1:0] s1_alt_va_reg;
    reg                   s1_sum_sel_reg;
    reg                   s1_new_reg;
    reg                   s1_misaligned_reg;
    reg  [LINE_BYTES-1:0] s1_mask_lo_reg;
    reg  [LINE_BYTES-1:0] s1_mask_hi_reg;

    wire                  s1_live;
    wire                  s1_noncanon;
    wire [      VA_W-1:0] s1_va_hi;

    assign s1_live     = s1_valid_reg &
                         ~(flush_valid & younger_eq(s1_tag_reg, flush_tag, head_tag));
    assign s1_va       = s1_sum_sel_reg ? s1_sum_reg : s1_alt_va_reg;
    assign s1_noncanon = ~((&s1_va[VA_W-1:CANON_MSB]) | ~(|s1_va[VA_W-1:CANON_MSB]));
    assign s1_va_hi    = {s1_va[VA_W-1:OFF_W] + 1'b1, {OFF_W{1'b0}}};

    always @(posedge clk) begin
        if (rst) begin
            s1_valid_reg   <= 1'b0;
            s1_more_reg    <= 1'b0;
            s1_new_reg     <= 1'b0;
            s1_sum_sel_reg <= 1'b0;
        end else begin
            s1_valid_reg   <= s0_live | (s1_live & s1_more_reg) | rei_live;
            s1_more_reg    <= s0_live & s0_cross;
            s1_new_reg     <= s0_live;
            s1_sum_sel_reg <= s0_live;
        end
        s1_mask_lo_reg <= s0_mask_lo;
        s1_mask_hi_reg <= s0_mask_hi;

        // The sum is registered on its own and selected after the register,
        // so no mux sits between the S0 adder and its flops.
        s1_sum_reg     <= s0_sum;

        // new op, second half, or re-issue
        if (s0_live) begin
            s1_hi_reg         <= 1'b0;
            s1_idx_reg        <= s_sta_sq_idx;
            s1_tag_reg        <= s_sta_tag;
            s1_misaligned_reg <= s0_misaligned;
        end else if (s1_more_reg) begin
            s1_hi_reg         <= 1'b1;
            s1_alt_va_reg     <= s1_va_hi;
            s1_misaligned_reg <= 1'b0;
        end else begin
            s1_hi_reg         <= rei_hi_reg;
            s1_idx_reg        <= rei_idx_reg;
            s1_tag_reg        <= rei_tag;
            s1_alt_va_reg     <= rei_hi_reg ? rei_va_hi : rei_va_lo;
            s1_misaligned_reg <= 1'b0;
        end
    end

    assign m_tlb_req_valid = s1_valid_reg;
    assign m_tlb_req_vaddr = s1_va;
    assign m_tlb_req_store = 1'b1;

    // first S1 pass of a new op writes its VA and masks
    assign s1_write        = s1_live & s1_new_reg;
    assign s1_idx          = s1_idx_reg;
    assign s1_split        = s1_more_reg;
    assign s1_mask_lo      = s1_mask_lo_reg;
    assign s1_mask_hi      = s1_mask_hi_reg;

    // ========================================================================
    // Store-address pipe, S2: DTLB response and entry write
    // ========================================================================
    always @(posedge clk) begin
        if (rst) begin
            s2_valid_reg <= 1'b0;
        end else begin
            s2_valid_reg <= s1_live;
        end
        s2_hi_reg         <= s1_hi_reg;
        s2_idx_reg        <= s1_idx_reg;
        s2_tag_reg        <= s1_tag_reg;
        s2_va_reg         <= s1_va;
        s2_misaligned_reg <= s1_misaligned_reg;
        s2_noncanon_reg   <= s1_noncanon;
    end

    wire s2_live;
    wire s2_hit;
    wire s2_miss;

    assign s2_live = s2_valid_reg & ~(flush_valid & younger_eq(s2_tag_reg, flush_tag, head_tag));
    assign s2_hit  = m_tlb_resp_hit & ~xl_fault;
    assign s2_miss = ~m_tlb_resp_hit & ~xl_fault;
    assign s2_line = m_tlb_resp_paddr[PA_W-1:OFF_W];

    reg [SQ_DEPTH-1:0] s2_sel;

    // The entry decode leaves the flush out, to keep the flush compare off
    // the load search and the entry flops. A flushed pass can only update
    // an entry that the same flush removes, and every load that sees such
    // a store in its search is at or after the flush tag and is removed
    // too. Only the resolve and fault events apply the flush.
    //
    // A second half that faults while the first is still untranslated is
    // parked instead, so the fault of the lower address is the one reported.
    always @* begin : b_s2_decode
        integer si;

        for (si = 0; si < SQ_DEPTH; si = si + 1) begin
            s2_sel[si]      = s2_valid_reg & (s2_idx_reg == si[SQ_IDX_W-1:0]) &
                              valid[si] & ~fault[si];
            s2_hit_lo[si]   = s2_sel[si] & s2_hit & ~s2_hi_reg;
            s2_hit_hi[si]   = s2_sel[si] & s2_hit & s2_hi_reg;
            s2_fault[si]    = s2_sel[si] & xl_fault & (~s2_hi_reg | lo_ok[si]);
            s2_defer[si]    = s2_sel[si] & xl_fault & s2_hi_reg & ~lo_ok[si];
            s2_miss_lo[si]  = s2_sel[si] & s2_miss & ~s2_hi_reg;
            s2_miss_hi[si]  = s2_sel[si] & s2_miss & s2_hi_reg;
            s2_resolves[si] = ~resolved[si] &
                              (s2_fault[si] |
                               (s2_hit_lo[si] & (~split[si] | hi_ok[si])) |
                               (s2_hit_hi[si] & lo_ok[si]));
        end
    end

    assign res_valid   = s2_live & (|s2_resolves);
    assign res_ptr     = {wrap[s2_idx_reg], s2_idx_reg};
    assign fault_valid = s2_live & (|s2_fault);
    assign fault_tag   = s2_tag_reg;
    assign fault_cause = xl_cause;
    assign fault_vaddr = s2_va_reg;

endmodule
