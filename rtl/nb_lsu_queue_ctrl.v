// ============================================================================
// nb_lsu_queue_ctrl.v : allocation, pointers, commit and oldest fault
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_queue_ctrl #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input wire clk,
    input wire rst,

    // allocate port
    input  wire [           3:0] s_alloc_valid,
    input  wire [4*`NB_OP_W-1:0] s_alloc_op,
    output wire [4*LQ_IDX_W-1:0] s_alloc_lq_idx,
    output wire [4*SQ_IDX_W-1:0] s_alloc_sq_idx,
    output wire [           2:0] s_alloc_lq_free,
    output wire [           2:0] s_alloc_sq_free,

    // allocation writes
    output wire [           3:0] lq_alloc_valid,
    output wire [4*LQ_IDX_W-1:0] lq_alloc_idx,
    output wire [4*SQ_PTR_W-1:0] lq_alloc_sq_pos,
    output wire [           3:0] sq_alloc_valid,
    output wire [4*SQ_PTR_W-1:0] sq_alloc_ptr,

    // commit port
    input  wire [            3:0] s_commit_valid,
    input  wire [4*`NB_TAG_W-1:0] s_commit_tag,
    input  wire [4*`NB_TAG_W-1:0] lq_head_tags,
    input  wire [            3:0] lq_head_valid,
    input  wire [4*`NB_TAG_W-1:0] sq_cmt_tags,
    input  wire [            3:0] sq_cmt_valid,
    output wire [            2:0] lq_commit_n,
    output wire [            2:0] sq_commit_n,

    // flush, and the kept entries counted in the cycle after it
    input wire              flush_valid,
    input wire [LQ_IDX_W:0] lq_flush_keep,
    input wire [SQ_IDX_W:0] sq_flush_keep,

    // pointers
    input  wire                sq_drain,
    output wire [LQ_PTR_W-1:0] lq_head_ptr,
    output wire [LQ_PTR_W-1:0] lq_tail_ptr,
    output wire [SQ_PTR_W-1:0] sq_head_ptr,
    output wire [SQ_PTR_W-1:0] sq_cmt_ptr,
    output wire [SQ_PTR_W-1:0] sq_tail_ptr,

    // commit-ready port
    input  wire [2:0] lq_ready_n,
    input  wire [2:0] sq_ready_n,
    output wire [2:0] m_cready_lq,
    output wire [2:0] m_cready_sq,

    // faults from the three AGUs: load pipe 0, load pipe 1, store
    input  wire [    `NB_TAG_W-1:0] head_tag,
    input  wire [    `NB_TAG_W-1:0] flush_tag,
    input  wire [              2:0] fault_valid,
    input  wire [  3*`NB_TAG_W-1:0] fault_tag,
    input  wire [3*`NB_CAUSE_W-1:0] fault_cause,
    input  wire [   3*`NB_VA_W-1:0] fault_vaddr,
    output wire                     m_fault_valid,
    output wire [    `NB_TAG_W-1:0] m_fault_tag,
    output wire [  `NB_CAUSE_W-1:0] m_fault_cause,
    output wire [     `NB_VA_W-1:0] m_fault_vaddr,

    // mode change and status
    input  wire mode_hold,
    output wire lq_empty,
    output wire sq_empty,
    output wire cnt_lq_full,
    output wire cnt_sq_full
);

    // ========================================================================
    // Constants and pointer arithmetic
    // ========================================================================
    localparam TAG_W = `NB_TAG_W;
    localparam CNT_W = 3;
    localparam SLOTS = 4;
    localparam FREE_MAX = 3'd4;

    localparam [LQ_IDX_W+1:0] LQ_DEPTH_SUM = LQ_DEPTH[LQ_IDX_W+1:0];
    localparam [SQ_IDX_W+1:0] SQ_DEPTH_SUM = SQ_DEPTH[SQ_IDX_W+1:0];
    localparam [LQ_IDX_W:0] LQ_DEPTH_CNT = LQ_DEPTH[LQ_IDX_W:0];
    localparam [SQ_IDX_W:0] SQ_DEPTH_CNT = SQ_DEPTH[SQ_IDX_W:0];

    // Depths need not be powers of two, so every advance wraps by compare
    function [LQ_PTR_W-1:0] lq_advance;
        input [LQ_PTR_W-1:0] ptr;
        input [LQ_IDX_W:0] count;
        reg [LQ_IDX_W+1:0] sum;
        begin
            sum = {1'b0, ptr[LQ_IDX_W-1:0]} + {1'b0, count};
            if (sum >= LQ_DEPTH_SUM) begin
                lq_advance = {~ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0] - LQ_DEPTH_SUM[LQ_IDX_W-1:0]};
            end else begin
                lq_advance = {ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
            end
        end
    endfunction

    function [SQ_PTR_W-1:0] sq_advance;
        input [SQ_PTR_W-1:0] ptr;
        input [SQ_IDX_W:0] count;
        reg [SQ_IDX_W+1:0] sum;
        begin
            sum = {1'b0, ptr[SQ_IDX_W-1:0]} + {1'b0, count};
            if (sum >= SQ_DEPTH_SUM) begin
                sq_advance = {~ptr[SQ_IDX_W], sum[SQ_IDX_W-1:0] - SQ_DEPTH_SUM[SQ_IDX_W-1:0]};
            end else begin
                sq_advance = {ptr[SQ_IDX_W], sum[SQ_IDX_W-1:0]};
            end
        end
    endfunction

    function [LQ_IDX_W-1:0] lq_index;
        input [LQ_IDX_W-1:0] idx;
        input [LQ_IDX_W:0] count;
        reg [LQ_IDX_W+1:0] sum;
        begin
            sum = {2'b00, idx} + {1'b0, count};
            if (sum >= LQ_DEPTH_SUM) begin
                lq_index = sum[LQ_IDX_W-1:0] - LQ_DEPTH_SUM[LQ_IDX_W-1:0];
            end else begin
                lq_index = sum[LQ_IDX_W-1:0];
            end
        end
    endfunction

    // entries from head to tail
    function [LQ_IDX_W:0] lq_used;
        input [LQ_PTR_W-1:0] head;
        input [LQ_PTR_W-1:0] tail;
        begin
            if (head[LQ_IDX_W] == tail[LQ_IDX_W]) begin
                lq_used = {1'b0, tail[LQ_IDX_W-1:0]} - {1'b0, head[LQ_IDX_W-1:0]};
            end else begin
                lq_used = LQ_DEPTH_CNT + {1'b0, tail[LQ_IDX_W-1:0]} - {1'b0, head[LQ_IDX_W-1:0]};
            end
        end
    endfunction

    function [SQ_IDX_W:0] sq_used;
        input [SQ_PTR_W-1:0] head;
        input [SQ_PTR_W-1:0] tail;
        begin
            if (head[SQ_IDX_W] == tail[SQ_IDX_W]) begin
                sq_used = {1'b0, tail[SQ_IDX_W-1:0]} - {1'b0, head[SQ_IDX_W-1:0]};
            end else begin
                sq_used = SQ_DEPTH_CNT + {1'b0, tail[SQ_IDX_W-1:0]} - {1'b0, head[SQ_IDX_W-1:0]};
            end
        end
    endfunction

    // ========================================================================
    // Registers
    // ========================================================================
    reg     [   LQ_PTR_W-1:0] lq_head_reg;
    reg     [   LQ_PTR_W-1:0] lq_tail_reg;
    reg     [   SQ_PTR_W-1:0] sq_head_reg;
    reg     [   SQ_PTR_W-1:0] sq_cmt_reg;
    reg     [   SQ_PTR_W-1:0] sq_tail_reg;
    reg     [      CNT_W-1:0] lq_free_reg;
    reg     [      CNT_W-1:0] sq_free_reg;
    reg                       free_forced_reg;
    reg                       recover_reg;
    reg     [      CNT_W-1:0] cready_lq_reg;
    reg     [      CNT_W-1:0] cready_sq_reg;
    reg                       fault_valid_reg;
    reg     [      TAG_W-1:0] fault_tag_reg;
    reg     [`NB_CAUSE_W-1:0] fault_cause_reg;
    reg     [   `NB_VA_W-1:0] fault_vaddr_reg;

    reg     [   LQ_PTR_W-1:0] lq_head_next;
    reg     [   LQ_PTR_W-1:0] lq_tail_next;
    reg     [   SQ_PTR_W-1:0] sq_head_next;
    reg     [   SQ_PTR_W-1:0] sq_cmt_next;
    reg     [   SQ_PTR_W-1:0] sq_tail_next;
    reg     [      CNT_W-1:0] lq_free_next;
    reg     [      CNT_W-1:0] sq_free_next;

    // ========================================================================
    // Allocation
    // ========================================================================
    // No allocation is taken in a flush cycle, because every op the ROB
    // offers then is younger than the flush tag, nor while the tails are
    // recovered in the cycle after it.
    wire                      alloc_allowed = ~rst & ~flush_valid & ~recover_reg;

    wire    [      SLOTS-1:0] slot_lq;
    wire    [      SLOTS-1:0] slot_sq;
    reg     [      CNT_W-1:0] lq_before                           [0:SLOTS-1];
    reg     [      CNT_W-1:0] sq_before                           [0:SLOTS-1];
    reg     [      CNT_W-1:0] lq_alloc_n;
    reg     [      CNT_W-1:0] sq_alloc_n;

    // entries taken by earlier slots
    integer                   aslot;
    always @(*) begin
        lq_alloc_n = {CNT_W{1'b0}};
        sq_alloc_n = {CNT_W{1'b0}};
        for (aslot = 0; aslot < SLOTS; aslot = aslot + 1) begin
            lq_before[aslot] = lq_alloc_n;
            sq_before[aslot] = sq_alloc_n;
            lq_alloc_n       = lq_alloc_n + {{(CNT_W - 1) {1'b0}}, slot_lq[aslot]};
            sq_alloc_n       = sq_alloc_n + {{(CNT_W - 1) {1'b0}}, slot_sq[aslot]};
        end
    end

    genvar slot;
    generate
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_alloc
            wire [`NB_OP_W-1:0] op;
            wire                takes_lq;
            wire                takes_sq;
            wire [LQ_IDX_W-1:0] lq_idx;
            wire [SQ_PTR_W-1:0] sq_ptr;

            assign op = s_alloc_op[slot*`NB_OP_W+:`NB_OP_W];
            assign takes_lq = (op != `NB_OP_STORE);
            assign takes_sq = (op == `NB_OP_STORE) || (op == `NB_OP_SC) ||
                              (op == `NB_OP_AMO) || (op == `NB_OP_FENCE_TSO);
            assign lq_idx = lq_index(
                lq_tail_reg[LQ_IDX_W-1:0], {{(LQ_IDX_W + 1 - CNT_W) {1'b0}}, lq_before[slot]}
            );
            assign sq_ptr = sq_advance(
                sq_tail_reg, {{(SQ_IDX_W + 1 - CNT_W) {1'b0}}, sq_before[slot]}
            );

            assign slot_lq[slot] = s_alloc_valid[slot] & takes_lq;
            assign slot_sq[slot] = s_alloc_valid[slot] & takes_sq;

            assign s_alloc_lq_idx[slot*LQ_IDX_W+:LQ_IDX_W] = lq_idx;
            assign s_alloc_sq_idx[slot*SQ_IDX_W+:SQ_IDX_W] = sq_ptr[SQ_IDX_W-1:0];
            assign lq_alloc_valid[slot] = slot_lq[slot] & alloc_allowed;
            assign lq_alloc_idx[slot*LQ_IDX_W+:LQ_IDX_W] = lq_idx;
            assign lq_alloc_sq_pos[slot*SQ_PTR_W+:SQ_PTR_W] = sq_ptr;
            assign sq_alloc_valid[slot] = slot_sq[slot] & alloc_allowed;
            assign sq_alloc_ptr[slot*SQ_PTR_W+:SQ_PTR_W] = sq_ptr;
        end
    endgenerate

    // ========================================================================
    // Commit matching
    // ========================================================================
    // Slot k can only meet LQ entries 0..k and SQ entries 0..k, so each
    // count is a short chain of small multiplexers over equality compares.
    reg     [TAG_W-1:0] commit_tag  [0:SLOTS-1];
    reg     [SLOTS-1:0] lq_hit_at   [0:SLOTS-1];
    reg     [SLOTS-1:0] sq_hit_at   [0:SLOTS-1];
    reg                 commit_live;
    reg                 lq_hit;
    reg                 sq_hit;
    reg     [CNT_W-1:0] lq_matched;
    reg     [CNT_W-1:0] sq_matched;

    integer             cslot;
    integer             centry;
    always @(*) begin
        for (cslot = 0; cslot < SLOTS; cslot = cslot + 1) begin
            commit_tag[cslot] = s_commit_tag[cslot*TAG_W+:TAG_W];
            for (centry = 0; centry < SLOTS; centry = centry + 1) begin
                lq_hit_at[cslot][centry] = (centry <= cslot) && lq_head_valid[centry] &&
                                           (lq_head_tags[centry*TAG_W+:TAG_W] == commit_tag[cslot]);
                sq_hit_at[cslot][centry] = (centry <= cslot) && sq_cmt_valid[centry] &&
                                           (sq_cmt_tags[centry*TAG_W+:TAG_W] == commit_tag[cslot]);
            end
        end

        commit_live = 1'b1;
        lq_matched  = {CNT_W{1'b0}};
        sq_matched  = {CNT_W{1'b0}};
        for (cslot = 0; cslot < SLOTS; cslot = cslot + 1) begin
            lq_hit      = lq_hit_at[cslot][lq_matched[1:0]];
            sq_hit      = sq_hit_at[cslot][sq_matched[1:0]];
            commit_live = commit_live & s_commit_valid[cslot] & (lq_hit | sq_hit);
            lq_matched  = lq_matched + {{(CNT_W - 1) {1'b0}}, commit_live & lq_hit};
            sq_matched  = sq_matched + {{(CNT_W - 1) {1'b0}}, commit_live & sq_hit};
        end
    end

    assign lq_commit_n = rst ? {CNT_W{1'b0}} : lq_matched;
    assign sq_commit_n = rst ? {CNT_W{1'b0}} : sq_matched;

    // ========================================================================
    // Pointers and free counts
    // ========================================================================
    // A flush only clears the valid bits of the removed entries. The queues
    // count the kept entries from their registered valid bits in the next
    // cycle, and the tails move back then. Nothing is allocated or committed
    // in that cycle, because the free and ready counts read zero.
    wire [LQ_PTR_W-1:0] lq_tail_alloc = lq_advance(
        lq_tail_reg, {{(LQ_IDX_W + 1 - CNT_W) {1'b0}}, lq_alloc_n}
    );
    wire [SQ_PTR_W-1:0] sq_tail_alloc = sq_advance(
        sq_tail_reg, {{(SQ_IDX_W + 1 - CNT_W) {1'b0}}, sq_alloc_n}
    );

    // The free counts start from the room of the registered pointers, less
    // this cycle's allocations, so only a saturating add of the late commit
    // and drain counts follows the commit match.
    wire [LQ_IDX_W:0] lq_room_now  = LQ_DEPTH_CNT - lq_used(lq_head_reg, lq_tail_reg);
    wire [SQ_IDX_W:0] sq_room_now  = SQ_DEPTH_CNT - sq_used(sq_head_reg, sq_tail_reg);
    wire [LQ_IDX_W:0] lq_room_base = recover_reg ? LQ_DEPTH_CNT - lq_flush_keep :
                                                   lq_room_now - {{(LQ_IDX_W + 1 - CNT_W) {1'b0}}, lq_alloc_n};
    wire [SQ_IDX_W:0] sq_room_base = recover_reg ? SQ_DEPTH_CNT - sq_flush_keep :
                                                   sq_room_now - {{(SQ_IDX_W + 1 - CNT_W) {1'b0}}, sq_alloc_n};
    wire              lq_room_wide = |lq_room_base[LQ_IDX_W:CNT_W-1];
    wire              sq_room_wide = |sq_room_base[SQ_IDX_W:CNT_W-1];
    wire [ CNT_W-1:0] lq_room_low  = {1'b0, lq_room_base[CNT_W-2:0]} + lq_commit_n;
    wire [ CNT_W-1:0] sq_room_low  = {1'b0, sq_room_base[CNT_W-2:0]} + {{(CNT_W - 1) {1'b0}}, sq_drain};

    // The replay unit pulls its check pointer back only once the LQ tail has
    // moved, so its count in the recovery cycle can still cover removed loads.
    // That count is cut to the kept entries. The SQ count is taken from the
    // registered valid bits, which the flush has already cleared.
    wire [CNT_W-1:0] lq_keep_low  = (|lq_flush_keep[LQ_IDX_W:CNT_W-1]) ? FREE_MAX : lq_flush_keep[CNT_W-1:0];
    wire [CNT_W-1:0] lq_ready_cut = (recover_reg && (lq_ready_n > lq_keep_low)) ? lq_keep_low : lq_ready_n;

    always @(*) begin
        lq_head_next = lq_advance(lq_head_reg, {{(LQ_IDX_W + 1 - CNT_W) {1'b0}}, lq_commit_n});
        sq_cmt_next  = sq_advance(sq_cmt_reg, {{(SQ_IDX_W + 1 - CNT_W) {1'b0}}, sq_commit_n});
        sq_head_next = sq_advance(sq_head_reg, {{SQ_IDX_W{1'b0}}, sq_drain});

        // tails move back past the last kept entry
        if (recover_reg) begin
            lq_tail_next = lq_advance(lq_head_reg, lq_flush_keep);
            sq_tail_next = sq_advance(sq_head_reg, sq_flush_keep);
        end else if (flush_valid) begin
            lq_tail_next = lq_tail_reg;
            sq_tail_next = sq_tail_reg;
        end else begin
            lq_tail_next = lq_tail_alloc;
            sq_tail_next = sq_tail_alloc;
        end

        // saturate at four
        if (lq_room_wide || (lq_room_low >= FREE_MAX)) begin
            lq_free_next = FREE_MAX;
        end else begin
            lq_free_next = lq_room_low;
        end

        if (sq_room_wide || (sq_room_low >= FREE_MAX)) begin
            sq_free_next = FREE_MAX;
        end else begin
            sq_free_next = sq_room_low;
        end
    end

    // Free and ready counts read zero in the cycle after a flush, which keeps
    // the flush recovery off the registered count path.
    always @(posedge clk) begin
        if (rst) begin
            lq_head_reg     <= {LQ_PTR_W{1'b0}};
            lq_tail_reg     <= {LQ_PTR_W{1'b0}};
            sq_head_reg     <= {SQ_PTR_W{1'b0}};
            sq_cmt_reg      <= {SQ_PTR_W{1'b0}};
            sq_tail_reg     <= {SQ_PTR_W{1'b0}};
            lq_free_reg     <= {CNT_W{1'b0}};
            sq_free_reg     <= {CNT_W{1'b0}};
            free_forced_reg <= 1'b1;
            recover_reg     <= 1'b0;
            cready_lq_reg   <= {CNT_W{1'b0}};
            cready_sq_reg   <= {CNT_W{1'b0}};
        end else begin
            lq_head_reg     <= lq_head_next;
            lq_tail_reg     <= lq_tail_next;
            sq_head_reg     <= sq_head_next;
            sq_cmt_reg      <= sq_cmt_next;
            sq_tail_reg     <= sq_tail_next;
            lq_free_reg     <= flush_valid ? {CNT_W{1'b0}} : lq_free_next;
            sq_free_reg     <= flush_valid ? {CNT_W{1'b0}} : sq_free_next;
            free_forced_reg <= flush_valid;
            recover_reg     <= flush_valid;
            cready_lq_reg   <= flush_valid ? {CNT_W{1'b0}} : lq_ready_cut;
            cready_sq_reg   <= flush_valid ? {CNT_W{1'b0}} : sq_ready_n;
        end
    end

    wire alloc_blocked = rst | mode_hold;

    assign s_alloc_lq_free = alloc_blocked ? {CNT_W{1'b0}} : lq_free_reg;
    assign s_alloc_sq_free = alloc_blocked ? {CNT_W{1'b0}} : sq_free_reg;
    assign m_cready_lq     = rst ? {CNT_W{1'b0}} : cready_lq_reg;
    assign m_cready_sq     = rst ? {CNT_W{1'b0}} : cready_sq_reg;

    assign lq_head_ptr     = lq_head_reg;
    assign lq_tail_ptr     = lq_tail_reg;
    assign sq_head_ptr     = sq_head_reg;
    assign sq_cmt_ptr      = sq_cmt_reg;
    assign sq_tail_ptr     = sq_tail_reg;

    // ========================================================================
    // Status
    // ========================================================================
    wire full_counted = ~rst & ~mode_hold & ~flush_valid & ~free_forced_reg;

    assign lq_empty    = (lq_head_reg == lq_tail_reg);
    assign sq_empty    = (sq_head_reg == sq_tail_reg);
    assign cnt_lq_full = full_counted & (lq_free_reg == {CNT_W{1'b0}});
    assign cnt_sq_full = full_counted & (sq_free_reg == {CNT_W{1'b0}});

    // ========================================================================
    // Oldest fault
    // ========================================================================
    // Candidate 0 is the held fault, candidates 1 to 3 are this cycle's
    // reports. A candidate drops out when the flush removes it or, for the
    // held one, when its op commits.
    localparam CANDS = 4;

    wire    [      TAG_W-1:0] flush_age = flush_tag - head_tag;
    wire    [      CANDS-1:0] cand_valid;
    wire    [      TAG_W-1:0] cand_tag                         [0:CANDS-1];
    wire    [      TAG_W-1:0] cand_age                         [0:CANDS-1];
    wire    [`NB_CAUSE_W-1:0] cand_cause                       [0:CANDS-1];
    wire    [   `NB_VA_W-1:0] cand_vaddr                       [0:CANDS-1];
    wire    [      CANDS-1:0] cand_live;

    reg                       held_committed;
    integer                   fslot;
    always @(*) begin
        held_committed = 1'b0;
        for (fslot = 0; fslot < SLOTS; fslot = fslot + 1) begin
            if (s_commit_valid[fslot] && (commit_tag[fslot] == fault_tag_reg)) begin
                held_committed = 1'b1;
            end
        end
    end

    assign cand_valid[0] = fault_valid_reg & ~held_committed;
    assign cand_tag[0]   = fault_tag_reg;
    assign cand_cause[0] = fault_cause_reg;
    assign cand_vaddr[0] = fault_vaddr_reg;

    genvar port;
    generate
        for (port = 0; port < 3; port = port + 1) begin : g_fault_in
            assign cand_valid[port+1] = fault_valid[port];
            assign cand_tag[port+1]   = fault_tag[port*TAG_W+:TAG_W];
            assign cand_cause[port+1] = fault_cause[port*`NB_CAUSE_W+:`NB_CAUSE_W];
            assign cand_vaddr[port+1] = fault_vaddr[port*`NB_VA_W+:`NB_VA_W];
        end

        for (port = 0; port < CANDS; port = port + 1) begin : g_cand
            assign cand_age[port] = cand_tag[port] - head_tag;
            assign cand_live[port] = cand_valid[port] &
                                     ~(flush_valid & (cand_age[port] >= flush_age));
        end
    endgenerate

    // two-level oldest select
    wire       pick_b0 = cand_live[1] & (~cand_live[0] | (cand_age[1] < cand_age[0]));
    wire       pick_b1 = cand_live[3] & (~cand_live[2] | (cand_age[3] < cand_age[2]));
    wire [1:0] win0 = pick_b0 ? 2'd1 : 2'd0;
    wire [1:0] win1 = pick_b1 ? 2'd3 : 2'd2;
    wire       live0 = cand_live[0] | cand_live[1];
    wire       live1 = cand_live[2] | cand_live[3];
    wire       pick_w1 = live1 & (~live0 | (cand_age[win1] < cand_age[win0]));
    wire [1:0] oldest = pick_w1 ? win1 : win0;

    always @(posedge clk) begin
        if (rst) begin
            fault_valid_reg <= 1'b0;
        end else begin
            fault_valid_reg <= live0 | live1;
        end
    end

    // fault payload, datapath only
    always @(posedge clk) begin
        if (live0 | live1) begin
            fault_tag_reg   <= cand_tag[oldest];
            fault_cause_reg <= cand_cause[oldest];
            fault_vaddr_reg <= cand_vaddr[oldest];
        end
    end

    assign m_fault_valid = fault_valid_reg;
    assign m_fault_tag   = fault_tag_reg;
    assign m_fault_cause = fault_cause_reg;
    assign m_fault_vaddr = fault_vaddr_reg;

endmodule
