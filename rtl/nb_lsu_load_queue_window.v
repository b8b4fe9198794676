// ============================================================================
// nb_lsu_load_queue_window.v : load queue filter state and check window
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_queue_window #(
    parameter LQ_DEPTH = 96,
    parameter EPOCH_W = `NB_EPOCH_W,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_PTR_W = 7,
    parameter GRAN_SET_W = `NB_GRAN_SET_W,
    parameter GRAN_TAG_W = `NB_GRAN_W - GRAN_SET_W
) (
    input wire clk,
    input wire rst,

    // pointers
    input wire [LQ_PTR_W-1:0] tail_ptr,
    input wire [LQ_PTR_W-1:0] chk_ptr,

    // L3 entry write, per pipe
    input wire [               1:0] wr_valid,
    input wire [    2*LQ_IDX_W-1:0] wr_idx,
    input wire [               1:0] wr_split,
    input wire [               1:0] wr_unres,
    input wire [               1:0] wr_reord,
    input wire [     2*EPOCH_W-1:0] wr_snoop0,
    input wire [     2*EPOCH_W-1:0] wr_snoop1,
    input wire [2*`NB_BUCKET_W-1:0] wr_bucket0,
    input wire [2*`NB_BUCKET_W-1:0] wr_bucket1,
    input wire [     2*EPOCH_W-1:0] wr_fill,
    input wire [     2*EPOCH_W-1:0] wr_rpl,
    input wire [               1:0] wr_wrapped,
    input wire [    2*SQ_PTR_W-1:0] wr_bound,
    input wire [  2*GRAN_SET_W-1:0] wr_gran0,
    input wire [  2*GRAN_SET_W-1:0] wr_gran1,
    input wire [               1:0] wr_gran1_en,
    input wire                      any_wrap,

    // entry state
    input wire [LQ_DEPTH-1:0] alloc_hit,
    input wire [LQ_DEPTH-1:0] entry_done,
    input wire [LQ_DEPTH-1:0] entry_load,
    input wire [LQ_DEPTH-1:0] entry_io,
    input wire [LQ_DEPTH-1:0] entry_fault,
    input wire [LQ_DEPTH*SQ_PTR_W-1:0] entry_sq_pos,
    input wire [ LQ_DEPTH*`NB_PA_W-1:0] entry_pa,
    input wire [LQ_DEPTH*`NB_LINE_W-1:0] entry_pa_hi,

    // check window at chk_ptr
    output wire [               3:0] win_valid,
    output wire [               3:0] win_done,
    output wire [               3:0] win_nocheck,
    output wire [               3:0] win_reord,
    output wire [               3:0] win_unres,
    output wire [               3:0] win_wrapped,
    output wire [               3:0] win_split,
    output wire [     4*EPOCH_W-1:0] win_snoop0,
    output wire [     4*EPOCH_W-1:0] win_snoop1,
    output wire [4*`NB_BUCKET_W-1:0] win_bucket0,
    output wire [4*`NB_BUCKET_W-1:0] win_bucket1,
    output wire [     4*EPOCH_W-1:0] win_fill,
    output wire [     4*EPOCH_W-1:0] win_rpl,
    output wire [    4*SQ_PTR_W-1:0] win_sq_pos,
    output wire [    4*SQ_PTR_W-1:0] win_bound,
    output wire [  4*GRAN_SET_W-1:0] win_gran0,
    output wire [  4*GRAN_SET_W-1:0] win_gran1,
    output wire [               3:0] win_gran1_en,
    output wire [  4*GRAN_TAG_W-1:0] win_tag0,
    output wire [  4*GRAN_TAG_W-1:0] win_tag1,
    output wire [      LQ_IDX_W-1:0] det_idx
);

    // ========================================================================
    // Constants
    // ========================================================================
    localparam [LQ_IDX_W:0] LQ_SIZE = LQ_DEPTH[LQ_IDX_W:0];

    // ========================================================================
    // Pointer arithmetic
    // ========================================================================
    function automatic [LQ_IDX_W-1:0] lq_idx_at;
        input [LQ_IDX_W-1:0] idx;
        input [LQ_IDX_W:0] count;
        reg [LQ_IDX_W:0] sum;
        begin
            sum = {1'b0, idx} + count;
            if (sum >= LQ_SIZE) begin
                lq_idx_at = sum[LQ_IDX_W-1:0] - LQ_SIZE[LQ_IDX_W-1:0];
            end else begin
                lq_idx_at = sum[LQ_IDX_W-1:0];
            end
        end
    endfunction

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

    // ========================================================================
    // L3 write index
    // ========================================================================
    reg [LQ_IDX_W-1:0] wr_at[0:1];

    always @* begin : wr_index
        integer p;
        for (p = 0; p < 2; p = p + 1) begin
            wr_at[p] = wr_idx[p*LQ_IDX_W+:LQ_IDX_W];
        end
    end

    // ========================================================================
    // Filter state
    // ========================================================================
    reg [    LQ_DEPTH-1:0] split_reg;
    reg [    LQ_DEPTH-1:0] unres_reg;
    reg [    LQ_DEPTH-1:0] reord_reg;
    reg [    LQ_DEPTH-1:0] wrapped_reg;
    reg [     EPOCH_W-1:0] snoop0_reg   [0:LQ_DEPTH-1];
    reg [     EPOCH_W-1:0] snoop1_reg   [0:LQ_DEPTH-1];
    reg [`NB_BUCKET_W-1:0] bucket0_reg  [0:LQ_DEPTH-1];
    reg [`NB_BUCKET_W-1:0] bucket1_reg  [0:LQ_DEPTH-1];
    reg [     EPOCH_W-1:0] fill_reg     [0:LQ_DEPTH-1];
    reg [     EPOCH_W-1:0] rpl_reg      [0:LQ_DEPTH-1];
    reg [    SQ_PTR_W-1:0] bound_reg    [0:LQ_DEPTH-1];
    reg [  GRAN_SET_W-1:0] gran0_reg    [0:LQ_DEPTH-1];
    reg [  GRAN_SET_W-1:0] gran1_reg    [0:LQ_DEPTH-1];
    reg [    LQ_DEPTH-1:0] gran1_en_reg;
    reg [    LQ_DEPTH-1:0] wr_hit       [         0:1];

    always @* begin : wr_hits
        integer i;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            wr_hit[0][i] = wr_valid[0] && (wr_at[0] == i[LQ_IDX_W-1:0]);
            wr_hit[1][i] = wr_valid[1] && (wr_at[1] == i[LQ_IDX_W-1:0]);
        end
    end

    always @(posedge clk) begin : entry_fields
        integer i;
        integer p;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            if (alloc_hit[i]) begin
                split_reg[i] <= 1'b0;
                unres_reg[i] <= 1'b0;
                reord_reg[i] <= 1'b0;
            end

            for (p = 0; p < 2; p = p + 1) begin
                if (wr_hit[p][i]) begin
                    split_reg[i]    <= wr_split[p];
                    unres_reg[i]    <= wr_unres[p];
                    reord_reg[i]    <= wr_reord[p];
                    snoop0_reg[i]   <= wr_snoop0[p*EPOCH_W+:EPOCH_W];
                    snoop1_reg[i]   <= wr_snoop1[p*EPOCH_W+:EPOCH_W];
                    bucket0_reg[i]  <= wr_bucket0[p*`NB_BUCKET_W+:`NB_BUCKET_W];
                    bucket1_reg[i]  <= wr_bucket1[p*`NB_BUCKET_W+:`NB_BUCKET_W];
                    fill_reg[i]     <= wr_fill[p*EPOCH_W+:EPOCH_W];
                    rpl_reg[i]      <= wr_rpl[p*EPOCH_W+:EPOCH_W];
                    bound_reg[i]    <= wr_bound[p*SQ_PTR_W+:SQ_PTR_W];
                    gran0_reg[i]    <= wr_gran0[p*GRAN_SET_W+:GRAN_SET_W];
                    gran1_reg[i]    <= wr_gran1[p*GRAN_SET_W+:GRAN_SET_W];
                    gran1_en_reg[i] <= wr_gran1_en[p];
                end
            end
        end
    end

    // Wrapped flag. A wrap in the cycle of the done write is also taken,
    // because the pipe may not have counted it.
    always @(posedge clk) begin : entry_flags
        integer i;
        integer p;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            if (rst) begin
                wrapped_reg[i] <= 1'b0;
            end else begin
                if (alloc_hit[i]) begin
                    wrapped_reg[i] <= 1'b0;
                end else if (any_wrap && entry_done[i]) begin
                    wrapped_reg[i] <= 1'b1;
                end
                for (p = 0; p < 2; p = p + 1) begin
                    if (wr_hit[p][i]) begin
                        wrapped_reg[i] <= wr_wrapped[p] || any_wrap;
                    end
                end
            end
        end
    end

    // ========================================================================
    // Check window
    // ========================================================================
    reg  [      LQ_IDX_W-1:0] win_at                                    [0:3];
    wire [        LQ_IDX_W:0] win_room = lq_ptr_dist(tail_ptr, chk_ptr);
    reg  [               3:0] win_valid_r;
    reg  [               3:0] win_done_r;
    reg  [               3:0] win_nocheck_r;
    reg  [               3:0] win_reord_r;
    reg  [               3:0] win_unres_r;
    reg  [               3:0] win_wrapped_r;
    reg  [               3:0] win_split_r;
    reg  [     4*EPOCH_W-1:0] win_snoop0_r;
    reg  [     4*EPOCH_W-1:0] win_snoop1_r;
    reg  [4*`NB_BUCKET_W-1:0] win_bucket0_r;
    reg  [4*`NB_BUCKET_W-1:0] win_bucket1_r;
    reg  [     4*EPOCH_W-1:0] win_fill_r;
    reg  [     4*EPOCH_W-1:0] win_rpl_r;

    reg  [      LQ_DEPTH-1:0] win_hot                                   [0:3];
    reg  [               3:0] win_op_load;
    reg  [               3:0] win_io;
    reg  [               3:0] win_fault;

    // The window is read through one-hot selects decoded from the pointer,
    // which keeps the pointer-to-field path to a decode and an OR tree.
    always @* begin : win_comb
        integer i;
        integer k;
        integer slot;
        for (k = 0; k < 4; k = k + 1) begin
            win_at[k] = lq_idx_at(chk_ptr[LQ_IDX_W-1:0], k[LQ_IDX_W:0]);
            win_valid_r[k] = (k < win_room);
            win_done_r[k] = 1'b0;
            win_op_load[k] = 1'b0;
            win_io[k] = 1'b0;
            win_fault[k] = 1'b0;
            win_reord_r[k] = 1'b0;
            win_unres_r[k] = 1'b0;
            win_wrapped_r[k] = 1'b0;
            win_split_r[k] = 1'b0;
            win_snoop0_r[k*EPOCH_W+:EPOCH_W] = {EPOCH_W{1'b0}};
            win_snoop1_r[k*EPOCH_W+:EPOCH_W] = {EPOCH_W{1'b0}};
            win_bucket0_r[k*`NB_BUCKET_W+:`NB_BUCKET_W] = {`NB_BUCKET_W{1'b0}};
            win_bucket1_r[k*`NB_BUCKET_W+:`NB_BUCKET_W] = {`NB_BUCKET_W{1'b0}};
            win_fill_r[k*EPOCH_W+:EPOCH_W] = {EPOCH_W{1'b0}};
            win_rpl_r[k*EPOCH_W+:EPOCH_W] = {EPOCH_W{1'b0}};
            for (i = 0; i < LQ_DEPTH; i = i + 1) begin
                slot          = (i + LQ_DEPTH - k) % LQ_DEPTH;
                win_hot[k][i] = ({{(32 - LQ_IDX_W) {1'b0}}, chk_ptr[LQ_IDX_W-1:0]} == slot);
                if (win_hot[k][i]) begin
                    win_done_r[k] = win_done_r[k] | entry_done[i];
                    win_op_load[k] = win_op_load[k] | entry_load[i];
                    win_io[k] = win_io[k] | entry_io[i];
                    win_fault[k] = win_fault[k] | entry_fault[i];
                    win_reord_r[k] = win_reord_r[k] | reord_reg[i];
                    win_unres_r[k] = win_unres_r[k] | unres_reg[i];
                    win_wrapped_r[k] = win_wrapped_r[k] | wrapped_reg[i];
                    win_split_r[k] = win_split_r[k] | split_reg[i];
                    win_snoop0_r[k*EPOCH_W+:EPOCH_W] = win_snoop0_r[k*EPOCH_W+:EPOCH_W] |
                                                       snoop0_reg[i];
                    win_snoop1_r[k*EPOCH_W+:EPOCH_W] = win_snoop1_r[k*EPOCH_W+:EPOCH_W] |
                                                       snoop1_reg[i];
                    win_bucket0_r[k*`NB_BUCKET_W+:`NB_BUCKET_W] =
                        win_bucket0_r[k*`NB_BUCKET_W+:`NB_BUCKET_W] | bucket0_reg[i];
                    win_bucket1_r[k*`NB_BUCKET_W+:`NB_BUCKET_W] =
                        win_bucket1_r[k*`NB_BUCKET_W+:`NB_BUCKET_W] | bucket1_reg[i];
                    win_fill_r[k*EPOCH_W+:EPOCH_W] = win_fill_r[k*EPOCH_W+:EPOCH_W] | fill_reg[i];
                    win_rpl_r[k*EPOCH_W+:EPOCH_W] = win_rpl_r[k*EPOCH_W+:EPOCH_W] | rpl_reg[i];
                end
            end
            win_nocheck_r[k] = !win_op_load[k] || win_io[k] || win_fault[k];
        end
    end

    assign win_valid   = win_valid_r;
    assign win_done    = win_done_r;
    assign win_nocheck = win_nocheck_r;
    assign win_reord   = win_reord_r;
    assign win_unres   = win_unres_r;
    assign win_wrapped = win_wrapped_r;
    assign win_split   = win_split_r;
    assign win_snoop0  = win_snoop0_r;
    assign win_snoop1  = win_snoop1_r;
    assign win_bucket0 = win_bucket0_r;
    assign win_bucket1 = win_bucket1_r;
    assign win_fill    = win_fill_r;
    assign win_rpl     = win_rpl_r;

    assign det_idx     = win_at[0];

    // ========================================================================
    // Address check fields of the window
    // ========================================================================
    // Read through the same one-hot selects. The block reads only the
    // selects and the entry fields, so it can move to a registered stage fed
    // by the next pointer without touching the rest of the window.
    //
    // Tags are read from the physical address of the entry. The second
    // granule lies in the line of the last half, which is the load's own line
    // unless the load is split.
    reg [  4*SQ_PTR_W-1:0] win_sq_pos_r;
    reg [  4*SQ_PTR_W-1:0] win_bound_r;
    reg [4*GRAN_SET_W-1:0] win_gran0_r;
    reg [4*GRAN_SET_W-1:0] win_gran1_r;
    reg [             3:0] win_gran1_en_r;
    reg [4*GRAN_TAG_W-1:0] win_tag0_r;
    reg [4*GRAN_TAG_W-1:0] win_tag1_r;

    always @* begin : win_check_comb
        integer i;
        integer k;
        for (k = 0; k < 4; k = k + 1) begin
            win_sq_pos_r[k*SQ_PTR_W+:SQ_PTR_W]    = {SQ_PTR_W{1'b0}};
            win_bound_r[k*SQ_PTR_W+:SQ_PTR_W]     = {SQ_PTR_W{1'b0}};
            win_gran0_r[k*GRAN_SET_W+:GRAN_SET_W] = {GRAN_SET_W{1'b0}};
            win_gran1_r[k*GRAN_SET_W+:GRAN_SET_W] = {GRAN_SET_W{1'b0}};
            win_gran1_en_r[k]                     = 1'b0;
            win_tag0_r[k*GRAN_TAG_W+:GRAN_TAG_W]  = {GRAN_TAG_W{1'b0}};
            win_tag1_r[k*GRAN_TAG_W+:GRAN_TAG_W]  = {GRAN_TAG_W{1'b0}};
            for (i = 0; i < LQ_DEPTH; i = i + 1) begin
                if (win_hot[k][i]) begin
                    win_sq_pos_r[k*SQ_PTR_W+:SQ_PTR_W] = win_sq_pos_r[k*SQ_PTR_W+:SQ_PTR_W] |
                                                         entry_sq_pos[i*SQ_PTR_W+:SQ_PTR_W];
                    win_bound_r[k*SQ_PTR_W+:SQ_PTR_W] = win_bound_r[k*SQ_PTR_W+:SQ_PTR_W] |
                                                        bound_reg[i];
                    win_gran0_r[k*GRAN_SET_W+:GRAN_SET_W] =
                        win_gran0_r[k*GRAN_SET_W+:GRAN_SET_W] | gran0_reg[i];
                    win_gran1_r[k*GRAN_SET_W+:GRAN_SET_W] =
                        win_gran1_r[k*GRAN_SET_W+:GRAN_SET_W] | gran1_reg[i];
                    win_gran1_en_r[k] = win_gran1_en_r[k] | gran1_en_reg[i];
                    win_tag0_r[k*GRAN_TAG_W+:GRAN_TAG_W] = win_tag0_r[k*GRAN_TAG_W+:GRAN_TAG_W] |
                                                           entry_pa[i*`NB_PA_W+3+GRAN_SET_W+:GRAN_TAG_W];
                    win_tag1_r[k*GRAN_TAG_W+:GRAN_TAG_W] = win_tag1_r[k*GRAN_TAG_W+:GRAN_TAG_W] |
                                                           entry_pa_hi[i*`NB_LINE_W+GRAN_SET_W-3+:GRAN_TAG_W];
                end
            end
        end
    end

    assign win_sq_pos   = win_sq_pos_r;
    assign win_bound    = win_bound_r;
    assign win_gran0    = win_gran0_r;
    assign win_gran1    = win_gran1_r;
    assign win_gran1_en = win_gran1_en_r;
    assign win_tag0     = win_tag0_r;
    assign win_tag1     = win_tag1_r;

endmodule
