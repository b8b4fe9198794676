// ============================================================================
// nb_lsu_store_queue.v : store queue, store-address pipe and search
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_store_queue #(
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

    // store-data port
    input  wire                s_std_valid,
    output wire                s_std_ready,
    input  wire [SQ_IDX_W-1:0] s_std_sq_idx,
    input  wire [`NB_XLEN-1:0] s_std_data,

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
    input  wire                       walk_done,

    // allocation
    input wire [                 3:0] alloc_valid,
    input wire [      4*SQ_PTR_W-1:0] alloc_ptr,
    input wire [     4*`NB_TAG_W-1:0] alloc_tag,
    input wire [      4*`NB_OP_W-1:0] alloc_op,
    input wire [    4*`NB_SIZE_W-1:0] alloc_size,
    input wire [4*`NB_SSIT_IDX_W-1:0] alloc_ssit,

    // pointers, commit and flush
    input  wire [   SQ_PTR_W-1:0] head_ptr,
    input  wire [   SQ_PTR_W-1:0] cmt_ptr,
    input  wire [   SQ_PTR_W-1:0] tail_ptr,
    input  wire [            2:0] commit_n,
    input  wire [  `NB_TAG_W-1:0] head_tag,
    input  wire                   flush_valid,
    input  wire [  `NB_TAG_W-1:0] flush_tag,
    output wire [     SQ_IDX_W:0] flush_keep,
    output wire [4*`NB_TAG_W-1:0] cmt_tags,
    output wire [            3:0] cmt_valid,
    output wire [            2:0] ready_n,

    // load searches: request in L2, result in L3
    input  wire [                 1:0] srch_valid,
    input  wire [    2*`NB_LINE_W-1:0] srch_line,
    input  wire [2*`NB_LINE_BYTES-1:0] srch_mask,
    // verilator lint_off UNUSEDSIGNAL
    // A covering store is at most seven bytes below the load, so only the
    // offset within a doubleword sets the forward shift.
    input  wire [2*`NB_LINE_OFF_W-1:0] srch_off,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [      2*SQ_PTR_W-1:0] srch_sq_pos,
    output wire [                 1:0] srch_fwd,
    output wire [      2*`NB_XLEN-1:0] srch_data,
    output wire [                 1:0] srch_wait,
    output wire [      2*SQ_PTR_W-1:0] srch_wait_ptr,
    output wire [                 1:0] srch_wait_data,
    output wire [                 1:0] srch_unres,
    output wire [2*`NB_SSIT_IDX_W-1:0] srch_unres_ssit,

    // predicted-store check, level, per pipe
    input  wire [2*SQ_PTR_W-1:0] pred_ptr,
    output wire [           1:0] pred_pending,

    // events
    output wire                   res_valid,
    output wire [   SQ_PTR_W-1:0] res_ptr,
    output wire                   data_valid,
    output wire [   SQ_IDX_W-1:0] data_idx,
    output wire                   fault_valid,
    output wire [  `NB_TAG_W-1:0] fault_tag,
    output wire [`NB_CAUSE_W-1:0] fault_cause,
    output wire [   `NB_VA_W-1:0] fault_vaddr,

    // drain into the store buffer
    output wire                      drn_valid,
    input  wire                      drn_ready,
    output wire [    `NB_LINE_W-1:0] drn_line,
    output wire [`NB_LINE_OFF_W-1:0] drn_off,
    output wire [`NB_LINE_BYTES-1:0] drn_mask,
    output wire [      `NB_XLEN-1:0] drn_data,
    output wire [     `NB_DRN_W-1:0] drn_kind,
    output wire                      drain,

    // entry at the commit pointer, for head ops
    output wire                  cm_valid,
    output wire [  `NB_OP_W-1:0] cm_op,
    output wire [  `NB_PA_W-1:0] cm_pa,
    output wire [`NB_SIZE_W-1:0] cm_size,
    output wire [  `NB_XLEN-1:0] cm_data,
    output wire                  cm_resolved,
    output wire                  cm_data_ok,
    output wire                  cm_fault,
    output wire                  cm_io
);

    // ========================================================================
    // Parameters
    // ========================================================================
    localparam XLEN = `NB_XLEN;
    localparam VA_W = `NB_VA_W;
    localparam PA_W = `NB_PA_W;
    localparam TAG_W = `NB_TAG_W;
    localparam OP_W = `NB_OP_W;
    localparam SIZE_W = `NB_SIZE_W;
    localparam SSIT_W = `NB_SSIT_IDX_W;
    localparam LINE_W = `NB_LINE_W;
    localparam OFF_W = `NB_LINE_OFF_W;
    localparam LINE_BYTES = `NB_LINE_BYTES;
    localparam CAUSE_W = `NB_CAUSE_W;
    localparam CANON_MSB = 47;

    localparam GROUP = 8;
    localparam GROUP_W = 3;
    localparam NUM_GROUPS = (SQ_DEPTH + GROUP - 1) / GROUP;
    localparam NUM_SLOTS = NUM_GROUPS * GROUP;
    localparam CMT_WIN = 8;

    localparam [SQ_IDX_W+1:0] DEPTH_SUM = SQ_DEPTH[SQ_IDX_W+1:0];

    // ========================================================================
    // Pointer helpers
    // ========================================================================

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

    // index plus a small constant, modulo the depth
    function automatic [SQ_IDX_W-1:0] idx_add;
        input [SQ_IDX_W-1:0] idx;
        input [SQ_IDX_W:0] step;
        reg [SQ_IDX_W+1:0] sum;
        begin
            sum = {2'b00, idx} + {1'b0, step};
            if (sum >= DEPTH_SUM) sum = sum - DEPTH_SUM;
            idx_add = sum[SQ_IDX_W-1:0];
        end
    endfunction

    // tag at or after the flush tag, ages counted from the head tag
    function automatic younger_eq;
        input [TAG_W-1:0] tag;
        input [TAG_W-1:0] ref_tag;
        input [TAG_W-1:0] base_tag;
        begin
            younger_eq = ((tag - base_tag) >= (ref_tag - base_tag));
        end
    endfunction

    wire [SQ_IDX_W-1:0] head_idx;
    wire [SQ_IDX_W-1:0] cmt_idx;

    assign head_idx = head_ptr[SQ_IDX_W-1:0];
    assign cmt_idx  = cmt_ptr[SQ_IDX_W-1:0];

    // ========================================================================
    // Entry state
    // ========================================================================
    reg  [  SQ_DEPTH-1:0] valid_reg;
    reg  [  SQ_DEPTH-1:0] wrap_reg;
    reg  [  SQ_DEPTH-1:0] fence_reg;
    reg  [  SQ_DEPTH-1:0] plain_reg;
    reg  [  SQ_DEPTH-1:0] split_reg;
    reg  [  SQ_DEPTH-1:0] lo_ok_reg;
    reg  [  SQ_DEPTH-1:0] hi_ok_reg;
    reg  [  SQ_DEPTH-1:0] lo_park_reg;
    reg  [  SQ_DEPTH-1:0] hi_park_reg;
    reg  [  SQ_DEPTH-1:0] lo_wake_reg;
    reg  [  SQ_DEPTH-1:0] hi_wake_reg;
    reg  [  SQ_DEPTH-1:0] io_reg;
    reg  [  SQ_DEPTH-1:0] fault_reg;
    reg  [  SQ_DEPTH-1:0] data_ok_reg;

    reg  [     TAG_W-1:0] tag_reg     [0:SQ_DEPTH-1];
    reg  [      OP_W-1:0] op_reg      [0:SQ_DEPTH-1];
    reg  [    SIZE_W-1:0] size_reg    [0:SQ_DEPTH-1];
    reg  [    SSIT_W-1:0] ssit_reg    [0:SQ_DEPTH-1];
    reg  [      VA_W-1:0] va_reg      [0:SQ_DEPTH-1];
    reg  [    LINE_W-1:0] line_lo_reg [0:SQ_DEPTH-1];
    reg  [    LINE_W-1:0] line_hi_reg [0:SQ_DEPTH-1];
    reg  [LINE_BYTES-1:0] mask_lo_reg [0:SQ_DEPTH-1];
    reg  [LINE_BYTES-1:0] mask_hi_reg [0:SQ_DEPTH-1];
    reg  [      XLEN-1:0] data_reg    [0:SQ_DEPTH-1];

    wire [  SQ_DEPTH-1:0] resolved;
    wire [  SQ_DEPTH-1:0] uncommitted;

    genvar gi;
    generate
        for (gi = 0; gi < SQ_DEPTH; gi = gi + 1) begin : g_state
            assign resolved[gi]    = fence_reg[gi] | fault_reg[gi] |
                                     (lo_ok_reg[gi] & (~split_reg[gi] | hi_ok_reg[gi]));
            assign uncommitted[gi] = valid_reg[gi] & in_range(cmt_ptr, tail_ptr, gi);
        end
    endgenerate

    // ========================================================================
    // Flush
    // ========================================================================
    reg [SQ_DEPTH-1:0] remove;
    reg [  SQ_IDX_W:0] keep_count;

    always @* begin : b_flush
        integer fi;

        keep_count = {(SQ_IDX_W + 1) {1'b0}};
        for (fi = 0; fi < SQ_DEPTH; fi = fi + 1) begin
            remove[fi] = uncommitted[fi] & flush_valid &
                         younger_eq(tag_reg[fi], flush_tag, head_tag);
            keep_count = keep_count + {{SQ_IDX_W{1'b0}}, valid_reg[fi] & ~remove[fi]};
        end
    end

    assign flush_keep = keep_count;

    // ========================================================================
    // Store-address pipe, S0: issue and address add
    // ========================================================================
    reg                   sta_ready_reg;
    reg                   std_ready_reg;

    wire [      OP_W-1:0] s0_op;
    wire                  s0_fire;
    wire                  s0_live;
    wire                  s0_atomic;
    wire                  s0_cross;
    wire [      VA_W-1:0] s0_va;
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
    // not used here.
    // verilator lint_off UNUSEDSIGNAL
    wire [      VA_W-1:0] s0_va_hi;
    wire                  s0_noncanon;
    // verilator lint_on UNUSEDSIGNAL

    nb_lsu_agu u_agu (
        .base         (s_sta_base),
        .offset       (s_sta_offset),
        .size         (size_reg[s_sta_sq_idx]),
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

    assign s0_op     = op_reg[s_sta_sq_idx];
    assign s0_fire   = s_sta_valid & sta_ready_reg;
    assign s0_live   = s0_fire & ~(flush_valid & younger_eq(s_sta_tag, flush_tag, head_tag));
    assign s0_atomic = (s0_op == `NB_OP_SC) | (s0_op == `NB_OP_AMO);

    // a misaligned atomic faults on its first half and is never split
    assign s0_cross  = s0_line_cross & ~s0_misaligned;

    // ========================================================================
    // Re-issue of stores parked on a DTLB miss
    // ========================================================================
    reg  [SQ_DEPTH-1:0] rei_cand;
    reg  [SQ_DEPTH-1:0] rei_lo_cand;
    reg  [SQ_DEPTH-1:0] rei_upper;
    reg  [SQ_DEPTH-1:0] rei_one;
    reg  [SQ_IDX_W-1:0] rei_pick;
    reg                 rei_pick_hi;
    wire                rei_next;

    reg                 rei_valid_reg;
    reg                 rei_hi_reg;
    reg  [SQ_IDX_W-1:0] rei_idx_reg;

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
            rei_lo_cand[ri] = lo_park_reg[ri] & lo_wake_reg[ri];
            rei_cand[ri]    = valid_reg[ri] & ~fault_reg[ri] &
                              (rei_lo_cand[ri] |
                               (hi_park_reg[ri] & hi_wake_reg[ri] & lo_ok_reg[ri]));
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
    wire [VA_W-1:0] rei_va_lo;
    wire [VA_W-1:0] rei_va_hi;

    assign rei_live  = rei_valid_reg &
                       ~(flush_valid & younger_eq(tag_reg[rei_idx_reg], flush_tag, head_tag));
    assign rei_va_lo = va_reg[rei_idx_reg];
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

    assign s_sta_ready = sta_ready_reg;
    assign s_std_ready = std_ready_reg;

    // ========================================================================
    // Store-address pipe, S1: DTLB request and VA write
    // ========================================================================
    reg                   s1_valid_reg;
    reg                   s1_hi_reg;
    reg                   s1_more_reg;
    reg  [  SQ_IDX_W-1:0] s1_idx_reg;
    reg  [     TAG_W-1:0] s1_tag_reg;
    reg  [      VA_W-1:0] s1_va_reg;
    reg                   s1_new_reg;
    reg                   s1_misaligned_reg;
    reg  [LINE_BYTES-1:0] s1_mask_lo_reg;
    reg  [LINE_BYTES-1:0] s1_mask_hi_reg;

    wire                  s1_live;
    wire                  s1_noncanon;
    wire [      VA_W-1:0] s1_va_hi;

    assign s1_live     = s1_valid_reg &
                         ~(flush_valid & younger_eq(s1_tag_reg, flush_tag, head_tag));
    assign s1_noncanon = ~((&s1_va_reg[VA_W-1:CANON_MSB]) | ~(|s1_va_reg[VA_W-1:CANON_MSB]));
    assign s1_va_hi    = {s1_va_reg[VA_W-1:OFF_W] + 1'b1, {OFF_W{1'b0}}};

    always @(posedge clk) begin
        if (rst) begin
            s1_valid_reg <= 1'b0;
            s1_more_reg  <= 1'b0;
            s1_new_reg   <= 1'b0;
        end else begin
            s1_valid_reg <= s0_live | (s1_live & s1_more_reg) | rei_live;
            s1_more_reg  <= s0_live & s0_cross;
            s1_new_reg   <= s0_live;
        end
        s1_mask_lo_reg <= s0_mask_lo;
        s1_mask_hi_reg <= s0_mask_hi;

        // new op, second half, or re-issue
        if (s0_live) begin
            s1_hi_reg         <= 1'b0;
            s1_idx_reg        <= s_sta_sq_idx;
            s1_tag_reg        <= s_sta_tag;
            s1_va_reg         <= s0_va;
            s1_misaligned_reg <= s0_misaligned;
        end else if (s1_more_reg) begin
            s1_hi_reg         <= 1'b1;
            s1_va_reg         <= s1_va_hi;
            s1_misaligned_reg <= 1'b0;
        end else begin
            s1_hi_reg         <= rei_hi_reg;
            s1_idx_reg        <= rei_idx_reg;
            s1_tag_reg        <= tag_reg[rei_idx_reg];
            s1_va_reg         <= rei_hi_reg ? rei_va_hi : rei_va_lo;
            s1_misaligned_reg <= 1'b0;
        end
    end

    assign m_tlb_req_valid = s1_valid_reg;
    assign m_tlb_req_vaddr = s1_va_reg;
    assign m_tlb_req_store = 1'b1;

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
        s2_va_reg         <= s1_va_reg;
        s2_misaligned_reg <= s1_misaligned_reg;
        s2_noncanon_reg   <= s1_noncanon;
    end

    wire              s2_live;
    wire              s2_hit;
    wire              s2_miss;
    wire [LINE_W-1:0] s2_line;

    assign s2_live = s2_valid_reg & ~(flush_valid & younger_eq(s2_tag_reg, flush_tag, head_tag));
    assign s2_hit  = m_tlb_resp_hit & ~xl_fault;
    assign s2_miss = ~m_tlb_resp_hit & ~xl_fault;
    assign s2_line = m_tlb_resp_paddr[PA_W-1:OFF_W];

    assign s2_atomic = (op_reg[s2_idx_reg] == `NB_OP_SC) | (op_reg[s2_idx_reg] == `NB_OP_AMO);

    reg [SQ_DEPTH-1:0] s2_sel;
    reg [SQ_DEPTH-1:0] s2_hit_lo;
    reg [SQ_DEPTH-1:0] s2_hit_hi;
    reg [SQ_DEPTH-1:0] s2_fault;
    reg [SQ_DEPTH-1:0] s2_defer;
    reg [SQ_DEPTH-1:0] s2_miss_lo;
    reg [SQ_DEPTH-1:0] s2_miss_hi;
    reg [SQ_DEPTH-1:0] s2_resolves;

    // A second half that faults while the first is still untranslated is
    // parked instead, so the fault of the lower address is the one reported.
    always @* begin : b_s2_decode
        integer si;

        for (si = 0; si < SQ_DEPTH; si = si + 1) begin
            s2_sel[si]      = s2_live & (s2_idx_reg == si[SQ_IDX_W-1:0]) &
                              valid_reg[si] & ~fault_reg[si];
            s2_hit_lo[si]   = s2_sel[si] & s2_hit & ~s2_hi_reg;
            s2_hit_hi[si]   = s2_sel[si] & s2_hit & s2_hi_reg;
            s2_fault[si]    = s2_sel[si] & xl_fault & (~s2_hi_reg | lo_ok_reg[si]);
            s2_defer[si]    = s2_sel[si] & xl_fault & s2_hi_reg & ~lo_ok_reg[si];
            s2_miss_lo[si]  = s2_sel[si] & s2_miss & ~s2_hi_reg;
            s2_miss_hi[si]  = s2_sel[si] & s2_miss & s2_hi_reg;
            s2_resolves[si] = ~resolved[si] &
                              (s2_fault[si] |
                               (s2_hit_lo[si] & (~split_reg[si] | hi_ok_reg[si])) |
                               (s2_hit_hi[si] & lo_ok_reg[si]));
        end
    end

    assign res_valid   = |s2_resolves;
    assign res_ptr     = {wrap_reg[s2_idx_reg], s2_idx_reg};
    assign fault_valid = |s2_fault;
    assign fault_tag   = s2_tag_reg;
    assign fault_cause = xl_cause;
    assign fault_vaddr = s2_va_reg;

    // ========================================================================
    // Store data
    // ========================================================================
    wire                std_fire;

    reg  [SQ_DEPTH-1:0] std_sel;
    reg  [SQ_DEPTH-1:0] data_ok_next;
    reg  [    XLEN-1:0] data_next    [0:SQ_DEPTH-1];

    always @* begin : b_std_decode
        integer di;

        for (di = 0; di < SQ_DEPTH; di = di + 1) begin
            std_sel[di]      = std_fire & (s_std_sq_idx == di[SQ_IDX_W-1:0]);
            data_ok_next[di] = data_ok_reg[di] | std_sel[di];
            data_next[di]    = std_sel[di] ? s_std_data : data_reg[di];
        end
    end

    assign std_fire   = s_std_valid & std_ready_reg;
    assign data_valid = std_fire;
    assign data_idx   = s_std_sq_idx;

    // ========================================================================
    // Drain
    // ========================================================================
    reg                  drn_hi_reg;

    wire                 drn_split;
    wire                 drn_fire;
    wire [`NB_DRN_W-1:0] head_kind;

    assign head_kind = fence_reg[head_idx]                          ? `NB_DRN_BARRIER :
                       (fault_reg[head_idx] |
                        (op_reg[head_idx] != `NB_OP_STORE))         ? `NB_DRN_NOOP    :
                       io_reg[head_idx]                             ? `NB_DRN_IO      :
                                                                      `NB_DRN_STORE;

    assign drn_valid = (head_ptr != cmt_ptr) & valid_reg[head_idx];
    assign drn_split = split_reg[head_idx] &
                       ((head_kind == `NB_DRN_STORE) | (head_kind == `NB_DRN_IO));
    assign drn_fire  = drn_valid & drn_ready;
    assign drain     = drn_fire & (~drn_split | drn_hi_reg);

    assign drn_kind  = head_kind;
    assign drn_line  = drn_hi_reg ? line_hi_reg[head_idx] : line_lo_reg[head_idx];
    assign drn_mask  = drn_hi_reg ? mask_hi_reg[head_idx] : mask_lo_reg[head_idx];
    assign drn_off   = va_reg[head_idx][OFF_W-1:0];
    assign drn_data  = data_reg[head_idx];

    always @(posedge clk) begin
        if (rst) begin
            drn_hi_reg <= 1'b0;
        end else if (drain) begin
            drn_hi_reg <= 1'b0;
        end else if (drn_fire & drn_split) begin
            drn_hi_reg <= 1'b1;
        end
    end

    // ========================================================================
    // Entry update
    // ========================================================================
    reg [SQ_DEPTH-1:0] alloc_sel;
    reg [         1:0] alloc_slot[0:SQ_DEPTH-1];

    always @* begin : b_alloc_decode
        integer ai;
        integer ak;

        for (ai = 0; ai < SQ_DEPTH; ai = ai + 1) begin
            alloc_sel[ai]  = 1'b0;
            alloc_slot[ai] = 2'd0;
            for (ak = 0; ak < 4; ak = ak + 1) begin
                if (alloc_valid[ak] & (alloc_ptr[ak*SQ_PTR_W+:SQ_IDX_W] == ai[SQ_IDX_W-1:0])) begin
                    alloc_sel[ai]  = ~flush_valid;
                    alloc_slot[ai] = ak[1:0];
                end
            end
        end
    end

    generate
        for (gi = 0; gi < SQ_DEPTH; gi = gi + 1) begin : g_entry
            wire [     1:0] slot;
            wire [OP_W-1:0] new_op;
            wire            new_fence;
            wire            s1_sel;
            wire            drained;
            wire            rei_take_lo;
            wire            rei_take_hi;

            assign slot        = alloc_slot[gi];
            assign new_op      = alloc_op[slot*OP_W+:OP_W];
            assign new_fence   = (new_op == `NB_OP_FENCE_TSO);
            assign s1_sel      = s1_live & s1_new_reg & (s1_idx_reg == gi);
            assign drained     = drain & (head_idx == gi);
            assign rei_take_lo = rei_next & rei_one[gi] & rei_lo_cand[gi];
            assign rei_take_hi = rei_next & rei_one[gi] & ~rei_lo_cand[gi];

            // control
            always @(posedge clk) begin
                if (rst) begin
                    valid_reg[gi]   <= 1'b0;
                    fence_reg[gi]   <= 1'b0;
                    plain_reg[gi]   <= 1'b0;
                    split_reg[gi]   <= 1'b0;
                    lo_ok_reg[gi]   <= 1'b0;
                    hi_ok_reg[gi]   <= 1'b0;
                    lo_park_reg[gi] <= 1'b0;
                    hi_park_reg[gi] <= 1'b0;
                    lo_wake_reg[gi] <= 1'b0;
                    hi_wake_reg[gi] <= 1'b0;
                    io_reg[gi]      <= 1'b0;
                    fault_reg[gi]   <= 1'b0;
                    data_ok_reg[gi] <= 1'b0;
                end else begin
                    if (alloc_sel[gi]) begin
                        valid_reg[gi] <= 1'b1;
                    end else if (remove[gi] | drained) begin
                        valid_reg[gi] <= 1'b0;
                    end

                    if (alloc_sel[gi]) begin
                        fence_reg[gi] <= new_fence;
                        plain_reg[gi] <= (new_op == `NB_OP_STORE);
                        fault_reg[gi] <= 1'b0;
                        io_reg[gi]    <= 1'b0;
                    end else begin
                        fault_reg[gi] <= fault_reg[gi] | s2_fault[gi];
                        io_reg[gi]    <= io_reg[gi] |
                                         ((s2_hit_lo[gi] | s2_hit_hi[gi]) & m_tlb_resp_io);
                    end

                    if (s1_sel) begin
                        split_reg[gi] <= s1_more_reg;
                    end else if (alloc_sel[gi]) begin
                        split_reg[gi] <= 1'b0;
                    end

                    // translation state of each half
                    if (alloc_sel[gi]) begin
                        lo_ok_reg[gi] <= 1'b0;
                        hi_ok_reg[gi] <= 1'b0;
                    end else begin
                        lo_ok_reg[gi] <= lo_ok_reg[gi] | s2_hit_lo[gi];
                        hi_ok_reg[gi] <= hi_ok_reg[gi] | s2_hit_hi[gi];
                    end

                    if (alloc_sel[gi] | s2_fault[gi] | rei_take_lo) begin
                        lo_park_reg[gi] <= 1'b0;
                        lo_wake_reg[gi] <= 1'b0;
                    end else if (s2_miss_lo[gi]) begin
                        lo_park_reg[gi] <= 1'b1;
                        lo_wake_reg[gi] <= walk_done;
                    end else begin
                        lo_wake_reg[gi] <= lo_wake_reg[gi] | (lo_park_reg[gi] & walk_done);
                    end

                    if (alloc_sel[gi] | s2_fault[gi] | rei_take_hi) begin
                        hi_park_reg[gi] <= 1'b0;
                        hi_wake_reg[gi] <= 1'b0;
                    end else if (s2_miss_hi[gi] | s2_defer[gi]) begin
                        hi_park_reg[gi] <= 1'b1;
                        hi_wake_reg[gi] <= walk_done | s2_defer[gi];
                    end else begin
                        hi_wake_reg[gi] <= hi_wake_reg[gi] | (hi_park_reg[gi] & walk_done);
                    end

                    if (std_sel[gi]) begin
                        data_ok_reg[gi] <= 1'b1;
                    end else if (alloc_sel[gi]) begin
                        data_ok_reg[gi] <= new_fence;
                    end
                end
            end

            // datapath
            always @(posedge clk) begin
                if (alloc_sel[gi]) begin
                    wrap_reg[gi] <= alloc_ptr[slot*SQ_PTR_W+SQ_IDX_W];
                    tag_reg[gi]  <= alloc_tag[slot*TAG_W+:TAG_W];
                    op_reg[gi]   <= new_op;
                    size_reg[gi] <= alloc_size[slot*SIZE_W+:SIZE_W];
                    ssit_reg[gi] <= alloc_ssit[slot*SSIT_W+:SSIT_W];
                end
                if (s1_sel) begin
                    va_reg[gi]      <= s1_va_reg;
                    mask_lo_reg[gi] <= s1_mask_lo_reg;
                    mask_hi_reg[gi] <= s1_mask_hi_reg;
                end
                if (s2_hit_lo[gi]) begin
                    line_lo_reg[gi] <= s2_line;
                end
                if (s2_hit_hi[gi]) begin
                    line_hi_reg[gi] <= s2_line;
                end
                if (std_sel[gi]) begin
                    data_reg[gi] <= s_std_data;
                end
            end
        end
    endgenerate

    // ========================================================================
    // Commit window
    // ========================================================================
    reg [ CMT_WIN-1:0] win_ready;
    reg [SQ_DEPTH-1:0] commit_ok;
    reg [         3:0] ready_run;
    reg [         3:0] cmt_valid_bits;
    reg [ 4*TAG_W-1:0] cmt_tag_bits;

    // Ready as of the next cycle, so this cycle's data and resolves count in
    // the registered count the ROB sees there.
    always @* begin : b_commit_ok
        integer ci;

        for (ci = 0; ci < SQ_DEPTH; ci = ci + 1) begin
            commit_ok[ci] = uncommitted[ci] & ~remove[ci] &
                            (fault_reg[ci] | s2_fault[ci] |
                             ((resolved[ci] | s2_resolves[ci]) & data_ok_next[ci]));
        end
    end

    always @* begin : b_commit_win
        integer wi;

        win_ready      = {CMT_WIN{1'b0}};
        cmt_valid_bits = 4'd0;
        cmt_tag_bits   = {4 * TAG_W{1'b0}};
        for (wi = 0; wi < CMT_WIN; wi = wi + 1) begin
            if (wi < SQ_DEPTH) begin
                win_ready[wi] = commit_ok[idx_add(cmt_idx, wi[SQ_IDX_W:0])];
                if (wi < 4) begin
                    cmt_valid_bits[wi]           = uncommitted[idx_add(cmt_idx, wi[SQ_IDX_W:0])];
                    cmt_tag_bits[wi*TAG_W+:TAG_W] = tag_reg[idx_add(cmt_idx, wi[SQ_IDX_W:0])];
                end
            end
        end
    end

    // entries committed in this cycle are skipped
    always @* begin
        case (commit_n)
            3'd0:    ready_run = win_ready[3:0];
            3'd1:    ready_run = win_ready[4:1];
            3'd2:    ready_run = win_ready[5:2];
            3'd3:    ready_run = win_ready[6:3];
            3'd4:    ready_run = win_ready[7:4];
            default: ready_run = 4'd0;
        endcase
    end

    assign ready_n   = ~ready_run[0] ? 3'd0 :
                       ~ready_run[1] ? 3'd1 :
                       ~ready_run[2] ? 3'd2 :
                       ~ready_run[3] ? 3'd3 : 3'd4;
    assign cmt_tags  = cmt_tag_bits;
    assign cmt_valid = cmt_valid_bits;

    // ========================================================================
    // Entry at the commit pointer
    // ========================================================================
    assign cm_valid    = uncommitted[cmt_idx];
    assign cm_op       = op_reg[cmt_idx];
    assign cm_pa       = {line_lo_reg[cmt_idx], va_reg[cmt_idx][OFF_W-1:0]};
    assign cm_size     = size_reg[cmt_idx];
    assign cm_data     = data_reg[cmt_idx];
    assign cm_resolved = resolved[cmt_idx];
    assign cm_data_ok  = data_ok_reg[cmt_idx];
    assign cm_fault    = fault_reg[cmt_idx];
    assign cm_io       = io_reg[cmt_idx];

    // ========================================================================
    // Predicted-store check
    // ========================================================================
    genvar pp;
    generate
        for (pp = 0; pp < 2; pp = pp + 1) begin : g_pred
            wire [SQ_PTR_W-1:0] ptr;
            wire [SQ_IDX_W-1:0] idx;

            assign ptr              = pred_ptr[pp*SQ_PTR_W+:SQ_PTR_W];
            assign idx              = ptr[SQ_IDX_W-1:0];
            assign pred_pending[pp] = valid_reg[idx] & (wrap_reg[idx] == ptr[SQ_IDX_W]) &
                                      ~resolved[idx];
        end
    endgenerate

    // ========================================================================
    // Load search
    // ========================================================================
    generate
        for (pp = 0; pp < 2; pp = pp + 1) begin : g_search
            wire [    LINE_W-1:0] ld_line;
            wire [LINE_BYTES-1:0] ld_mask;
            wire [   GROUP_W-1:0] ld_off;
            wire [  SQ_PTR_W-1:0] ld_pos;
            wire                  s2_line_eq;

            assign ld_line    = srch_line[pp*LINE_W+:LINE_W];
            assign ld_mask    = srch_mask[pp*LINE_BYTES+:LINE_BYTES];
            assign ld_off     = srch_off[pp*OFF_W+:GROUP_W];
            assign ld_pos     = srch_sq_pos[pp*SQ_PTR_W+:SQ_PTR_W];
            assign s2_line_eq = (s2_line == ld_line);

            // ----------------------------------------------------------------
            // Stage 1 (L2): overlap against every entry
            // ----------------------------------------------------------------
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
                    older[mi]     = valid_reg[mi] & in_range(head_ptr, ld_pos, mi);
                    below_pos[mi] = (mi < ld_pos[SQ_IDX_W-1:0]);
                    overlap[mi]   = older[mi] & ~fault_reg[mi] & ~s2_fault[mi] &
                                    ((((lo_ok_reg[mi] & (line_lo_reg[mi] == ld_line)) |
                                       (s2_hit_lo[mi] & s2_line_eq)) &
                                      (|(mask_lo_reg[mi] & ld_mask))) |
                                     (((hi_ok_reg[mi] & (line_hi_reg[mi] == ld_line)) |
                                       (s2_hit_hi[mi] & s2_line_eq)) &
                                      (|(mask_hi_reg[mi] & ld_mask))));
                    unres[mi]     = older[mi] & ~resolved[mi] & ~s2_resolves[mi];
                    covered[mi]   = ~|(ld_mask & ~mask_lo_reg[mi]);
                    fwd_kind[mi]  = plain_reg[mi] & ~split_reg[mi] & ~io_reg[mi] &
                                    ~(s2_hit_lo[mi] & m_tlb_resp_io);
                end
            end

            // ----------------------------------------------------------------
            // Stage 1 (L2): youngest older candidate within each group
            // ----------------------------------------------------------------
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
            reg                  l3_valid_reg;

            genvar gg;
            for (gg = 0; gg < NUM_GROUPS; gg = gg + 1) begin : g_group
                wire [   GROUP-1:0] m_all;
                wire [   GROUP-1:0] m_below;
                wire [   GROUP-1:0] m_pick;
                wire [   GROUP-1:0] u_all;
                wire [   GROUP-1:0] u_below;
                wire [   GROUP-1:0] u_pick;

                reg  [   GROUP-1:0] m_one;
                reg  [   GROUP-1:0] u_one;
                reg                 win_cover;
                reg                 win_kind;
                reg                 win_data_ok;
                reg  [SQ_PTR_W-1:0] win_ptr;
                reg  [ GROUP_W-1:0] win_shift;
                reg  [    XLEN-1:0] win_data;
                reg  [  SSIT_W-1:0] win_ssit;

                assign m_all   = overlap[gg*GROUP+:GROUP];
                assign m_below = m_all & below_pos[gg*GROUP+:GROUP];
                assign m_pick  = (|m_below) ? m_below : m_all;
                assign u_all   = unres[gg*GROUP+:GROUP];
                assign u_below = u_all & below_pos[gg*GROUP+:GROUP];
                assign u_pick  = (|u_below) ? u_below : u_all;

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
                    for (gj = 0; gj < GROUP; gj = gj + 1) begin
                        m_one[gj] = m_pick[gj] & ~(|(m_pick >> (gj + 1)));
                        u_one[gj] = u_pick[gj] & ~(|(u_pick >> (gj + 1)));
                        ge        = gg * GROUP + gj;
                        if (ge < SQ_DEPTH) begin
                            win_cover   = win_cover | (m_one[gj] & covered[ge]);
                            win_kind    = win_kind | (m_one[gj] & fwd_kind[ge]);
                            win_data_ok = win_data_ok | (m_one[gj] & data_ok_next[ge]);
                            win_ptr     = win_ptr | ({SQ_PTR_W{m_one[gj]}} &
                                                     {wrap_reg[ge], ge[SQ_IDX_W-1:0]});
                            win_shift   = win_shift | ({GROUP_W{m_one[gj]}} &
                                                       (ld_off -
                                                        va_reg[ge][GROUP_W-1:0]));
                            win_data    = win_data | ({XLEN{m_one[gj]}} & data_next[ge]);
                            win_ssit    = win_ssit | ({SSIT_W{u_one[gj]}} & ssit_reg[ge]);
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
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    l3_valid_reg <= 1'b0;
                end else begin
                    l3_valid_reg <= srch_valid[pp];
                end
            end

            // ----------------------------------------------------------------
            // Stage 2 (L3): youngest of the group winners
            // ----------------------------------------------------------------
            wire [NUM_GROUPS-1:0] g_below;
            wire [NUM_GROUPS-1:0] g_pick;
            wire [NUM_GROUPS-1:0] v_below;
            wire [NUM_GROUPS-1:0] v_pick;
            wire                  found;
            wire                  usable;

            assign g_below = grp_valid_reg & grp_below_reg;
            assign g_pick  = (|g_below) ? g_below : grp_valid_reg;
            assign v_below = unr_valid_reg & unr_below_reg;
            assign v_pick  = (|v_below) ? v_below : unr_valid_reg;

            reg [NUM_GROUPS-1:0] g_one;
            reg [NUM_GROUPS-1:0] v_one;
            reg                  fin_cover;
            reg                  fin_kind;
            reg                  fin_data_ok;
            reg [  SQ_PTR_W-1:0] fin_ptr;
            reg [   GROUP_W-1:0] fin_shift;
            reg [      XLEN-1:0] fin_data;
            reg [    SSIT_W-1:0] fin_ssit;

            always @* begin : b_final_pick
                integer fj;

                fin_cover   = 1'b0;
                fin_kind    = 1'b0;
                fin_data_ok = 1'b0;
                fin_ptr     = {SQ_PTR_W{1'b0}};
                fin_shift   = {GROUP_W{1'b0}};
                fin_data    = {XLEN{1'b0}};
                fin_ssit    = {SSIT_W{1'b0}};
                for (fj = 0; fj < NUM_GROUPS; fj = fj + 1) begin
                    g_one[fj]   = g_pick[fj] & ~(|(g_pick >> (fj + 1)));
                    v_one[fj]   = v_pick[fj] & ~(|(v_pick >> (fj + 1)));
                    fin_cover   = fin_cover | (g_one[fj] & grp_cover_reg[fj]);
                    fin_kind    = fin_kind | (g_one[fj] & grp_kind_reg[fj]);
                    fin_data_ok = fin_data_ok | (g_one[fj] & grp_data_ok_reg[fj]);
                    fin_ptr     = fin_ptr | ({SQ_PTR_W{g_one[fj]}} & grp_ptr_reg[fj]);
                    fin_shift   = fin_shift | ({GROUP_W{g_one[fj]}} & grp_shift_reg[fj]);
                    fin_data    = fin_data | ({XLEN{g_one[fj]}} & grp_data_reg[fj]);
                    fin_ssit    = fin_ssit | ({SSIT_W{v_one[fj]}} & unr_ssit_reg[fj]);
                end
            end

            assign found  = l3_valid_reg & (|grp_valid_reg);
            assign usable = fin_cover & fin_kind & fin_data_ok;

            assign srch_fwd[pp]                       = found & usable;
            assign srch_wait[pp]                      = found & ~usable;
            assign srch_wait_data[pp]                 = found & fin_cover & fin_kind & ~fin_data_ok;
            assign srch_wait_ptr[pp*SQ_PTR_W+:SQ_PTR_W] = fin_ptr;
            assign srch_data[pp*XLEN+:XLEN]           = fin_data >> {fin_shift, 3'b000};
            assign srch_unres[pp]                     = l3_valid_reg & (|unr_valid_reg);
            assign srch_unres_ssit[pp*SSIT_W+:SSIT_W] = fin_ssit;
        end
    endgenerate

endmodule
