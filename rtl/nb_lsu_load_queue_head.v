// ============================================================================
// nb_lsu_load_queue_head.v : load queue head entries and commit counts
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_queue_head #(
    parameter LQ_DEPTH = 96,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1
) (
    // pointers and commit
    input  wire [   LQ_PTR_W-1:0] head_ptr,
    input  wire [ 4*LQ_IDX_W-1:0] head_index,
    input  wire [   LQ_PTR_W-1:0] chk_ptr,
    input  wire [            2:0] commit_n,
    output wire [4*`NB_TAG_W-1:0] head_tags,
    output wire [            3:0] head_valid,
    output wire [            2:0] ready_n,

    // entry state
    input wire [           LQ_DEPTH-1:0] entry_valid,
    input wire [           LQ_DEPTH-1:0] entry_parked,
    input wire [           LQ_DEPTH-1:0] entry_done,
    input wire [LQ_DEPTH*`NB_WAKE_W-1:0] entry_cause,
    input wire [ LQ_DEPTH*`NB_TAG_W-1:0] entry_tag,
    input wire [  LQ_DEPTH*`NB_OP_W-1:0] entry_op,
    input wire [LQ_DEPTH*`NB_FUNC_W-1:0] entry_func,
    input wire [LQ_DEPTH*`NB_SIZE_W-1:0] entry_size,
    input wire [           LQ_DEPTH-1:0] entry_signed,
    input wire [           LQ_DEPTH-1:0] entry_aq,
    input wire [           LQ_DEPTH-1:0] entry_rl,
    input wire [  LQ_DEPTH*`NB_PA_W-1:0] entry_pa,
    input wire [           LQ_DEPTH-1:0] entry_io,
    input wire [           LQ_DEPTH-1:0] entry_fault,

    // head entry for the store buffer's head-op engine
    output wire                  hd_valid,
    output wire [ `NB_TAG_W-1:0] hd_tag,
    output wire [  `NB_OP_W-1:0] hd_op,
    output wire [`NB_FUNC_W-1:0] hd_func,
    output wire [`NB_SIZE_W-1:0] hd_size,
    output wire                  hd_signed,
    output wire                  hd_aq,
    output wire                  hd_rl,
    output wire [  `NB_PA_W-1:0] hd_pa,
    output wire                  hd_io,
    output wire                  hd_wait,
    output wire                  hd_fault,

    // loads committed
    output wire [2:0] cnt_ld_commit
);

    // ========================================================================
    // Constants
    // ========================================================================
    localparam [LQ_IDX_W:0] LQ_SIZE = LQ_DEPTH[LQ_IDX_W:0];
    localparam LQ_PADDED = 1 << LQ_IDX_W;

    // ========================================================================
    // Pointer arithmetic
    // ========================================================================
    // Entries from b up to a, for a no more than one queue ahead of b
    function automatic [LQ_IDX_W:0] lq_ptr_dist;
        input [LQ_PTR_W-1:0] a;
        input [LQ_PTR_W-1:0] b;
        begin
            if (a[LQ_IDX_W] == b[LQ_IDX_W]) begin
                lq_ptr_dist = {1'b0, a[LQ_IDX_W-1:0]} - {1'b0, b[LQ_IDX_W-1:0]};
            end else begin
                lq_ptr_dist = {1'b0, a[LQ_IDX_W-1:0]} + LQ_SIZE - {1'b0, b[LQ_IDX_W-1:0]};
            end
        end
    endfunction

    reg [LQ_IDX_W-1:0] head_idx[0:3];

    always @* begin : head_slots
        integer k;
        for (k = 0; k < 4; k = k + 1) begin
            head_idx[k] = head_index[k*LQ_IDX_W+:LQ_IDX_W];
        end
    end

    // ========================================================================
    // Entry state padded to every index value
    // ========================================================================
    // Indices past the last entry read as zero. With a depth that is not a
    // power of two, a select past the end of the entry vectors would be
    // unknown in simulation and free in synthesis.
    wire [           LQ_PADDED-1:0] padded_valid;
    wire [           LQ_PADDED-1:0] padded_parked;
    wire [           LQ_PADDED-1:0] padded_done;
    wire [LQ_PADDED*`NB_WAKE_W-1:0] padded_cause;
    wire [ LQ_PADDED*`NB_TAG_W-1:0] padded_tag;
    wire [  LQ_PADDED*`NB_OP_W-1:0] padded_op;
    wire [LQ_PADDED*`NB_FUNC_W-1:0] padded_func;
    wire [LQ_PADDED*`NB_SIZE_W-1:0] padded_size;
    wire [           LQ_PADDED-1:0] padded_signed;
    wire [           LQ_PADDED-1:0] padded_aq;
    wire [           LQ_PADDED-1:0] padded_rl;
    wire [  LQ_PADDED*`NB_PA_W-1:0] padded_pa;
    wire [           LQ_PADDED-1:0] padded_io;
    wire [           LQ_PADDED-1:0] padded_fault;

    assign padded_valid[LQ_DEPTH-1:0]            = entry_valid;
    assign padded_parked[LQ_DEPTH-1:0]           = entry_parked;
    assign padded_done[LQ_DEPTH-1:0]             = entry_done;
    assign padded_cause[LQ_DEPTH*`NB_WAKE_W-1:0] = entry_cause;
    assign padded_tag[LQ_DEPTH*`NB_TAG_W-1:0]    = entry_tag;
    assign padded_op[LQ_DEPTH*`NB_OP_W-1:0]      = entry_op;
    assign padded_func[LQ_DEPTH*`NB_FUNC_W-1:0]  = entry_func;
    assign padded_size[LQ_DEPTH*`NB_SIZE_W-1:0]  = entry_size;
    assign padded_signed[LQ_DEPTH-1:0]           = entry_signed;
    assign padded_aq[LQ_DEPTH-1:0]               = entry_aq;
    assign padded_rl[LQ_DEPTH-1:0]               = entry_rl;
    assign padded_pa[LQ_DEPTH*`NB_PA_W-1:0]      = entry_pa;
    assign padded_io[LQ_DEPTH-1:0]               = entry_io;
    assign padded_fault[LQ_DEPTH-1:0]            = entry_fault;

    generate
        if (LQ_PADDED > LQ_DEPTH) begin : g_pad
            localparam PAD = LQ_PADDED - LQ_DEPTH;

            assign padded_valid[LQ_DEPTH+:PAD] = {PAD{1'b0}};
            assign padded_parked[LQ_DEPTH+:PAD] = {PAD{1'b0}};
            assign padded_done[LQ_DEPTH+:PAD] = {PAD{1'b0}};
            assign padded_cause[LQ_DEPTH*`NB_WAKE_W+:PAD*`NB_WAKE_W] = {(PAD * `NB_WAKE_W) {1'b0}};
            assign padded_tag[LQ_DEPTH*`NB_TAG_W+:PAD*`NB_TAG_W] = {(PAD * `NB_TAG_W) {1'b0}};
            assign padded_op[LQ_DEPTH*`NB_OP_W+:PAD*`NB_OP_W] = {(PAD * `NB_OP_W) {1'b0}};
            assign padded_func[LQ_DEPTH*`NB_FUNC_W+:PAD*`NB_FUNC_W] = {(PAD * `NB_FUNC_W) {1'b0}};
            assign padded_size[LQ_DEPTH*`NB_SIZE_W+:PAD*`NB_SIZE_W] = {(PAD * `NB_SIZE_W) {1'b0}};
            assign padded_signed[LQ_DEPTH+:PAD] = {PAD{1'b0}};
            assign padded_aq[LQ_DEPTH+:PAD] = {PAD{1'b0}};
            assign padded_rl[LQ_DEPTH+:PAD] = {PAD{1'b0}};
            assign padded_pa[LQ_DEPTH*`NB_PA_W+:PAD*`NB_PA_W] = {(PAD * `NB_PA_W) {1'b0}};
            assign padded_io[LQ_DEPTH+:PAD] = {PAD{1'b0}};
            assign padded_fault[LQ_DEPTH+:PAD] = {PAD{1'b0}};
        end
    endgenerate

    // ========================================================================
    // Head entries, commit-ready count and commit counter
    // ========================================================================
    reg  [4*`NB_TAG_W-1:0] head_tags_r;
    reg  [            3:0] head_valid_r;
    reg  [            2:0] ld_commit_r;
    wire [     LQ_IDX_W:0] checked = lq_ptr_dist(chk_ptr, head_ptr);
    reg  [     LQ_IDX_W:0] ready_left;
    reg  [     LQ_IDX_W:0] commit_count;

    always @* begin : head_comb
        integer k;
        for (k = 0; k < 4; k = k + 1) begin
            head_tags_r[k*`NB_TAG_W+:`NB_TAG_W] = padded_tag[head_idx[k]*`NB_TAG_W+:`NB_TAG_W];
            head_valid_r[k]                     = padded_valid[head_idx[k]];
        end
    end

    // Kept apart from the head read, because the commit count is formed
    // from the head tags outside this unit.
    always @* begin : commit_comb
        integer k;
        commit_count      = {(LQ_IDX_W + 1) {1'b0}};
        commit_count[2:0] = commit_n;
        ld_commit_r       = 3'd0;
        for (k = 0; k < 4; k = k + 1) begin
            if ((k < commit_n) && (padded_op[head_idx[k]*`NB_OP_W+:`NB_OP_W] == `NB_OP_LOAD)) begin
                ld_commit_r = ld_commit_r + 3'd1;
            end
        end

        if (checked > commit_count) begin
            ready_left = checked - commit_count;
        end else begin
            ready_left = {(LQ_IDX_W + 1) {1'b0}};
        end
    end

    assign head_tags     = head_tags_r;
    assign head_valid    = head_valid_r;
    assign ready_n       = (ready_left > 4) ? 3'd4 : ready_left[2:0];
    assign cnt_ld_commit = ld_commit_r;

    // ========================================================================
    // Head op
    // ========================================================================
    wire [LQ_IDX_W-1:0] hd_at = head_idx[0];
    wire [`NB_OP_W-1:0] hd_op_w = padded_op[hd_at*`NB_OP_W+:`NB_OP_W];
    wire                       hd_no_issue = (hd_op_w == `NB_OP_SC) || (hd_op_w == `NB_OP_AMO) ||
                                             (hd_op_w == `NB_OP_FENCE) ||
                                             (hd_op_w == `NB_OP_FENCE_TSO);

    assign hd_valid = padded_valid[hd_at];
    assign hd_tag = padded_tag[hd_at*`NB_TAG_W+:`NB_TAG_W];
    assign hd_op = hd_op_w;
    assign hd_func = padded_func[hd_at*`NB_FUNC_W+:`NB_FUNC_W];
    assign hd_size = padded_size[hd_at*`NB_SIZE_W+:`NB_SIZE_W];
    assign hd_signed = padded_signed[hd_at];
    assign hd_aq = padded_aq[hd_at];
    assign hd_rl = padded_rl[hd_at];
    assign hd_pa = padded_pa[hd_at*`NB_PA_W+:`NB_PA_W];
    assign hd_io = padded_io[hd_at];
    assign hd_fault = padded_fault[hd_at];
    assign hd_wait   = padded_valid[hd_at] &&
                       ((hd_no_issue && !padded_done[hd_at]) ||
                        (padded_parked[hd_at] &&
                         (padded_cause[hd_at*`NB_WAKE_W+:`NB_WAKE_W] == `NB_WAKE_HEAD)));

endmodule
