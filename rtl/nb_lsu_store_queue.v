// ============================================================================
// nb_lsu_store_queue.v : store queue entries, commit and drain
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
    input  wire [       `NB_PA_W-1:0] m_tlb_resp_paddr,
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
    input  wire [2*`NB_LINE_OFF_W-1:0] srch_off,
    input  wire [      2*SQ_PTR_W-1:0] srch_sq_pos,
    output wire [                 1:0] srch_fwd,
    output wire [      2*`NB_XLEN-1:0] srch_data,
    output wire [                 1:0] srch_wait,
    output wire [      2*SQ_PTR_W-1:0] srch_wait_ptr,
    output wire [                 1:0] srch_wait_data,
    output wire [                 1:0] srch_unres,
    output wire [2*`NB_SSIT_IDX_W-1:0] srch_unres_ssit,
    output wire [      2*SQ_PTR_W-1:0] srch_bound,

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
    output wire                      drn_writes,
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
    localparam TAG_W = `NB_TAG_W;
    localparam OP_W = `NB_OP_W;
    localparam SIZE_W = `NB_SIZE_W;
    localparam SSIT_W = `NB_SSIT_IDX_W;
    localparam LINE_W = `NB_LINE_W;
    localparam OFF_W = `NB_LINE_OFF_W;
    localparam LINE_BYTES = `NB_LINE_BYTES;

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
    wire [  SQ_DEPTH-1:0] atomic;

    genvar gi;
    generate
        for (gi = 0; gi < SQ_DEPTH; gi = gi + 1) begin : g_state
            assign resolved[gi]    = fence_reg[gi] | fault_reg[gi] |
                                     (lo_ok_reg[gi] & (~split_reg[gi] | hi_ok_reg[gi]));
            assign uncommitted[gi] = valid_reg[gi] & in_range(cmt_ptr, tail_ptr, gi);
            assign atomic[gi]      = (op_reg[gi] == `NB_OP_SC) | (op_reg[gi] == `NB_OP_AMO);
        end
    endgenerate

    // ========================================================================
    // Flush
    // ========================================================================
    reg [SQ_DEPTH-1:0] remove;
    reg [  SQ_IDX_W:0] keep_count;

    // The flush cycle only clears the removed entries. The kept entries are
    // counted from the registered valid bits in the next cycle, when queue
    // control moves the tail back.
    always @* begin : b_flush
        integer fi;

        keep_count = {(SQ_IDX_W + 1) {1'b0}};
        for (fi = 0; fi < SQ_DEPTH; fi = fi + 1) begin
            remove[fi] = uncommitted[fi] & flush_valid &
                         younger_eq(tag_reg[fi], flush_tag, head_tag);
            keep_count = keep_count + {{SQ_IDX_W{1'b0}}, valid_reg[fi]};
        end
    end

    assign flush_keep = keep_count;

    // ========================================================================
    // Store-address pipe
    // ========================================================================
    wire [      OP_W-1:0] s0_op;
    wire [    SIZE_W-1:0] s0_size;
    wire [  SQ_IDX_W-1:0] rei_idx;
    wire [     TAG_W-1:0] rei_tag;
    wire [      VA_W-1:0] rei_va_lo;

    wire                  rei_next;
    wire [  SQ_DEPTH-1:0] rei_one;
    wire [  SQ_DEPTH-1:0] rei_lo_cand;

    wire                  s1_write;
    wire [  SQ_IDX_W-1:0] s1_idx;
    wire                  s1_split;
    wire [      VA_W-1:0] s1_va;
    wire [LINE_BYTES-1:0] s1_mask_lo;
    wire [LINE_BYTES-1:0] s1_mask_hi;

    wire [    LINE_W-1:0] s2_line;
    wire [  SQ_DEPTH-1:0] s2_hit_lo;
    wire [  SQ_DEPTH-1:0] s2_hit_hi;
    wire [  SQ_DEPTH-1:0] s2_fault;
    wire [  SQ_DEPTH-1:0] s2_defer;
    wire [  SQ_DEPTH-1:0] s2_miss_lo;
    wire [  SQ_DEPTH-1:0] s2_miss_hi;
    wire [  SQ_DEPTH-1:0] s2_resolves;

    assign s0_op     = op_reg[s_sta_sq_idx];
    assign s0_size   = size_reg[s_sta_sq_idx];
    assign rei_tag   = tag_reg[rei_idx];
    assign rei_va_lo = va_reg[rei_idx];

    nb_lsu_sq_address_pipe #(
        .SQ_DEPTH(SQ_DEPTH)
    ) u_address_pipe (
        .clk             (clk),
        .rst             (rst),
        .s_sta_valid     (s_sta_valid),
        .s_sta_ready     (s_sta_ready),
        .s_sta_tag       (s_sta_tag),
        .s_sta_sq_idx    (s_sta_sq_idx),
        .s_sta_base      (s_sta_base),
        .s_sta_offset    (s_sta_offset),
        .s_std_ready     (s_std_ready),
        .m_tlb_req_valid (m_tlb_req_valid),
        .m_tlb_req_vaddr (m_tlb_req_vaddr),
        .m_tlb_req_store (m_tlb_req_store),
        .m_tlb_resp_hit  (m_tlb_resp_hit),
        .m_tlb_resp_paddr(m_tlb_resp_paddr),
        .m_tlb_resp_fault(m_tlb_resp_fault),
        .m_tlb_resp_io   (m_tlb_resp_io),
        .head_idx        (head_idx),
        .head_tag        (head_tag),
        .flush_valid     (flush_valid),
        .flush_tag       (flush_tag),
        .s0_op           (s0_op),
        .s0_size         (s0_size),
        .rei_idx         (rei_idx),
        .rei_tag         (rei_tag),
        .rei_va_lo       (rei_va_lo),
        .valid           (valid_reg),
        .wrap            (wrap_reg),
        .split           (split_reg),
        .lo_ok           (lo_ok_reg),
        .hi_ok           (hi_ok_reg),
        .lo_park         (lo_park_reg),
        .hi_park         (hi_park_reg),
        .lo_wake         (lo_wake_reg),
        .hi_wake         (hi_wake_reg),
        .fault           (fault_reg),
        .resolved        (resolved),
        .atomic          (atomic),
        .rei_next        (rei_next),
        .rei_one         (rei_one),
        .rei_lo_cand     (rei_lo_cand),
        .s1_write        (s1_write),
        .s1_idx          (s1_idx),
        .s1_split        (s1_split),
        .s1_va           (s1_va),
        .s1_mask_lo      (s1_mask_lo),
        .s1_mask_hi      (s1_mask_hi),
        .s2_line         (s2_line),
        .s2_hit_lo       (s2_hit_lo),
        .s2_hit_hi       (s2_hit_hi),
        .s2_fault        (s2_fault),
        .s2_defer        (s2_defer),
        .s2_miss_lo      (s2_miss_lo),
        .s2_miss_hi      (s2_miss_hi),
        .s2_resolves     (s2_resolves),
        .res_valid       (res_valid),
        .res_ptr         (res_ptr),
        .fault_valid     (fault_valid),
        .fault_tag       (fault_tag),
        .fault_cause     (fault_cause),
        .fault_vaddr     (fault_vaddr)
    );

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

    assign std_fire   = s_std_valid & s_std_ready;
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

    // FENCE.TSO and faulted entries leave without writing memory
    assign drn_writes = drn_valid & ~fence_reg[head_idx] & ~fault_reg[head_idx] &
                        ((op_reg[head_idx] == `NB_OP_STORE) | atomic[head_idx]);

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
            assign s1_sel      = s1_write & (s1_idx == gi);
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
                        split_reg[gi] <= s1_split;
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
                    va_reg[gi]      <= s1_va;
                    mask_lo_reg[gi] <= s1_mask_lo;
                    mask_hi_reg[gi] <= s1_mask_hi;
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
    wire [    SQ_DEPTH*LINE_W-1:0] line_lo_all;
    wire [    SQ_DEPTH*LINE_W-1:0] line_hi_all;
    wire [SQ_DEPTH*LINE_BYTES-1:0] mask_lo_all;
    wire [SQ_DEPTH*LINE_BYTES-1:0] mask_hi_all;
    wire [     SQ_DEPTH*OFF_W-1:0] va_off_all;
    wire [      SQ_DEPTH*XLEN-1:0] data_next_all;
    wire [    SQ_DEPTH*SSIT_W-1:0] ssit_all;

    generate
        for (gi = 0; gi < SQ_DEPTH; gi = gi + 1) begin : g_fields
            assign line_lo_all[gi*LINE_W+:LINE_W]         = line_lo_reg[gi];
            assign line_hi_all[gi*LINE_W+:LINE_W]         = line_hi_reg[gi];
            assign mask_lo_all[gi*LINE_BYTES+:LINE_BYTES] = mask_lo_reg[gi];
            assign mask_hi_all[gi*LINE_BYTES+:LINE_BYTES] = mask_hi_reg[gi];
            assign va_off_all[gi*OFF_W+:OFF_W]            = va_reg[gi][OFF_W-1:0];
            assign data_next_all[gi*XLEN+:XLEN]           = data_next[gi];
            assign ssit_all[gi*SSIT_W+:SSIT_W]            = ssit_reg[gi];
        end

        for (pp = 0; pp < 2; pp = pp + 1) begin : g_search
            nb_lsu_sq_search #(
                .SQ_DEPTH(SQ_DEPTH)
            ) u_search (
                .clk            (clk),
                .rst            (rst),
                .ld_valid       (srch_valid[pp]),
                .ld_line        (srch_line[pp*LINE_W+:LINE_W]),
                .ld_mask        (srch_mask[pp*LINE_BYTES+:LINE_BYTES]),
                .ld_off         (srch_off[pp*OFF_W+:OFF_W]),
                .ld_pos         (srch_sq_pos[pp*SQ_PTR_W+:SQ_PTR_W]),
                .srch_fwd       (srch_fwd[pp]),
                .srch_data      (srch_data[pp*XLEN+:XLEN]),
                .srch_wait      (srch_wait[pp]),
                .srch_wait_ptr  (srch_wait_ptr[pp*SQ_PTR_W+:SQ_PTR_W]),
                .srch_wait_data (srch_wait_data[pp]),
                .srch_unres     (srch_unres[pp]),
                .srch_unres_ssit(srch_unres_ssit[pp*SSIT_W+:SSIT_W]),
                .srch_bound     (srch_bound[pp*SQ_PTR_W+:SQ_PTR_W]),
                .head_ptr       (head_ptr),
                .valid          (valid_reg),
                .wrap           (wrap_reg),
                .plain          (plain_reg),
                .split          (split_reg),
                .lo_ok          (lo_ok_reg),
                .hi_ok          (hi_ok_reg),
                .io             (io_reg),
                .fault          (fault_reg),
                .resolved       (resolved),
                .data_ok_next   (data_ok_next),
                .line_lo        (line_lo_all),
                .line_hi        (line_hi_all),
                .mask_lo        (mask_lo_all),
                .mask_hi        (mask_hi_all),
                .va_off         (va_off_all),
                .data_next      (data_next_all),
                .ssit           (ssit_all),
                .m_tlb_resp_io  (m_tlb_resp_io),
                .s2_line        (s2_line),
                .s2_hit_lo      (s2_hit_lo),
                .s2_hit_hi      (s2_hit_hi),
                .s2_fault       (s2_fault),
                .s2_resolves    (s2_resolves)
            );
        end
    endgenerate

endmodule
