// ============================================================================
// nb_lsu_load_queue_entries.v : load queue entry storage and control
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_queue_entries #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_PTR_W = SQ_IDX_W + 1,
    parameter WID_W    = (SQ_PTR_W > 4) ? SQ_PTR_W : 4
) (
    input wire clk,
    input wire rst,

    // allocation
    input wire [                 3:0] alloc_valid,
    input wire [      4*LQ_IDX_W-1:0] alloc_idx,
    input wire [      4*SQ_PTR_W-1:0] alloc_sq_pos,
    input wire [     4*`NB_TAG_W-1:0] alloc_tag,
    input wire [      4*`NB_OP_W-1:0] alloc_op,
    input wire [    4*`NB_FUNC_W-1:0] alloc_func,
    input wire [    4*`NB_SIZE_W-1:0] alloc_size,
    input wire [                 3:0] alloc_signed,
    input wire [                 3:0] alloc_aq,
    input wire [                 3:0] alloc_rl,
    input wire [4*`NB_SSIT_IDX_W-1:0] alloc_ssit,

    // store-set prediction, one cycle after allocation
    input wire [           3:0] pred_valid,
    input wire [4*LQ_IDX_W-1:0] pred_lq_idx,
    input wire [4*SQ_PTR_W-1:0] pred_sq_ptr,

    // pointers, commit and flush
    input  wire [  LQ_PTR_W-1:0] head_ptr,
    input  wire [           2:0] commit_n,
    input  wire [ `NB_TAG_W-1:0] head_tag,
    input  wire                  flush_valid,
    input  wire [ `NB_TAG_W-1:0] flush_tag,
    output wire [    LQ_IDX_W:0] flush_keep,
    output wire [  LQ_PTR_W-1:0] flush_tail,
    output wire [4*LQ_IDX_W-1:0] head_index,

    // L3 entry write, per pipe
    input wire [                 1:0] wr_valid,
    input wire [      2*LQ_IDX_W-1:0] wr_idx,
    input wire [                 1:0] wr_fault,
    input wire [    2*`NB_WAKE_W-1:0] wr_wake,
    input wire [                 1:0] wr_wake_data,
    input wire [      2*`NB_PA_W-1:0] wr_pa,
    input wire [    2*`NB_LINE_W-1:0] wr_pa_hi,
    input wire [                 1:0] wr_io,
    input wire [2*`NB_SSIT_IDX_W-1:0] wr_unres_ssit,

    // write decode and wake matches
    input wire [         1:0] wr_exec,
    input wire [         1:0] wr_park,
    input wire [         1:0] wr_woken,
    input wire [ 2*WID_W-1:0] wr_park_id,
    input wire [LQ_DEPTH-1:0] wake_event,
    input wire [LQ_DEPTH-1:0] rei_hit,

    // entry state for the wake, re-issue, ordering and window logic
    output wire [           LQ_DEPTH-1:0] entry_alloc,
    output wire [           LQ_DEPTH-1:0] entry_valid,
    output wire [           LQ_DEPTH-1:0] entry_parked,
    output wire [           LQ_DEPTH-1:0] entry_woken,
    output wire [           LQ_DEPTH-1:0] entry_done,
    output wire [           LQ_DEPTH-1:0] entry_load,
    output wire [           LQ_DEPTH-1:0] entry_io,
    output wire [           LQ_DEPTH-1:0] entry_fault,
    output wire [           LQ_DEPTH-1:0] entry_pipe,
    output wire [LQ_DEPTH*`NB_WAKE_W-1:0] entry_cause,
    output wire [     LQ_DEPTH*WID_W-1:0] entry_wake_id,
    output wire [           LQ_DEPTH-1:0] entry_wake_data,
    output wire [ LQ_DEPTH*`NB_TAG_W-1:0] entry_tag,
    output wire [  LQ_DEPTH*`NB_OP_W-1:0] entry_op,
    output wire [LQ_DEPTH*`NB_FUNC_W-1:0] entry_func,
    output wire [LQ_DEPTH*`NB_SIZE_W-1:0] entry_size,
    output wire [           LQ_DEPTH-1:0] entry_signed,
    output wire [           LQ_DEPTH-1:0] entry_aq,
    output wire [           LQ_DEPTH-1:0] entry_rl,
    output wire [  LQ_DEPTH*`NB_PA_W-1:0] entry_pa,
    output wire [LQ_DEPTH*`NB_LINE_W-1:0] entry_pa_hi,
    output wire [  LQ_DEPTH*SQ_PTR_W-1:0] entry_sq_pos,
    output wire [           LQ_DEPTH-1:0] entry_pred_valid,
    output wire [  LQ_DEPTH*SQ_PTR_W-1:0] entry_pred_sq,

    // detail of the entry at the check pointer
    input  wire [      LQ_IDX_W-1:0] det_idx,
    output wire [     `NB_TAG_W-1:0] det_tag,
    output wire [      `NB_PA_W-1:0] det_pa,
    output wire [    `NB_LINE_W-1:0] det_pa_hi,
    output wire [    `NB_SIZE_W-1:0] det_size,
    output wire                      det_signed,
    output wire [      SQ_PTR_W-1:0] det_sq_pos,
    output wire [`NB_SSIT_IDX_W-1:0] det_ssit,
    output wire [`NB_SSIT_IDX_W-1:0] det_unres_ssit,

    // head op done
    input wire hop_done,

    // cycles with a load parked on each cause
    output wire cnt_wait_st,
    output wire cnt_pred,
    output wire cnt_l1_retry,
    output wire cnt_l1_miss,
    output wire cnt_tlb_miss
);

    // ========================================================================
    // Constants
    // ========================================================================
    localparam [LQ_IDX_W:0] LQ_SIZE = LQ_DEPTH[LQ_IDX_W:0];
    localparam LQ_PADDED = 1 << LQ_IDX_W;

    // Execution state of an entry
    localparam [1:0] EXE_PEND = 2'd0;  // not issued, or in a pipe
    localparam [1:0] EXE_PARK = 2'd1;
    localparam [1:0] EXE_WOKEN = 2'd2;
    localparam [1:0] EXE_DONE = 2'd3;

    // ========================================================================
    // Pointer arithmetic
    // ========================================================================
    function automatic [LQ_PTR_W-1:0] lq_ptr_add;
        input [LQ_PTR_W-1:0] ptr;
        input [LQ_IDX_W:0] count;
        reg [LQ_IDX_W:0] sum;
        begin
            sum = {1'b0, ptr[LQ_IDX_W-1:0]} + count;
            if (sum >= LQ_SIZE) begin
                lq_ptr_add = {~ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0] - LQ_SIZE[LQ_IDX_W-1:0]};
            end else begin
                lq_ptr_add = {ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
            end
        end
    endfunction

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

    // ========================================================================
    // Entry storage
    // ========================================================================
    // control
    reg  [      LQ_DEPTH-1:0] valid_reg;
    reg  [      LQ_DEPTH-1:0] valid_next;
    reg  [               1:0] exe_reg                          [0:LQ_DEPTH-1];
    reg  [               1:0] exe_next                         [0:LQ_DEPTH-1];
    reg  [      LQ_DEPTH-1:0] fault_reg;
    reg  [      LQ_DEPTH-1:0] fault_next;
    reg  [      LQ_DEPTH-1:0] pred_valid_reg;
    reg  [      LQ_DEPTH-1:0] pred_valid_next;
    reg  [      LQ_DEPTH-1:0] pipe_reg;
    reg  [    `NB_WAKE_W-1:0] cause_reg                        [0:LQ_DEPTH-1];
    reg  [         WID_W-1:0] wake_id_reg                      [0:LQ_DEPTH-1];
    reg  [      LQ_DEPTH-1:0] wake_data_reg;

    // allocation fields
    reg  [     `NB_TAG_W-1:0] tag_reg                          [0:LQ_DEPTH-1];
    reg  [      `NB_OP_W-1:0] op_reg                           [0:LQ_DEPTH-1];
    reg  [    `NB_FUNC_W-1:0] func_reg                         [0:LQ_DEPTH-1];
    reg  [    `NB_SIZE_W-1:0] size_reg                         [0:LQ_DEPTH-1];
    reg  [      LQ_DEPTH-1:0] signed_reg;
    reg  [      LQ_DEPTH-1:0] aq_reg;
    reg  [      LQ_DEPTH-1:0] rl_reg;
    reg  [`NB_SSIT_IDX_W-1:0] ssit_reg                         [0:LQ_DEPTH-1];
    reg  [      SQ_PTR_W-1:0] sq_pos_reg                       [0:LQ_DEPTH-1];
    reg  [      SQ_PTR_W-1:0] pred_sq_reg                      [0:LQ_DEPTH-1];

    // execution fields
    reg  [      `NB_PA_W-1:0] pa_reg                           [0:LQ_DEPTH-1];
    reg  [    `NB_LINE_W-1:0] pa_hi_reg                        [0:LQ_DEPTH-1];
    reg  [      LQ_DEPTH-1:0] io_reg;
    reg  [`NB_SSIT_IDX_W-1:0] unres_ssit_reg                   [0:LQ_DEPTH-1];

    // ========================================================================
    // Flush removal and commit
    // ========================================================================
    wire [     `NB_TAG_W-1:0] flush_age = flush_tag - head_tag;
    reg  [      LQ_DEPTH-1:0] remove;
    reg  [      LQ_DEPTH-1:0] commit_hit;
    reg  [        LQ_IDX_W:0] keep_count;
    reg  [      LQ_IDX_W-1:0] head_idx                         [         0:3];
    reg  [      LQ_PTR_W-1:0] new_tail;

    // Kept entries form one run from the head, so the count follows from the
    // last kept entry instead of a population count. It is taken from the
    // registered valid bits, so it holds in the cycle after a flush, and the
    // flush cycle itself only clears the removed entries.
    reg  [      LQ_DEPTH-1:0] kept;
    reg  [      LQ_DEPTH-1:0] kept_last;
    reg  [      LQ_IDX_W-1:0] last_idx;
    reg  [        LQ_IDX_W:0] last_span;

    always @* begin : head_slots
        integer k;
        for (k = 0; k < 4; k = k + 1) begin
            head_idx[k] = lq_idx_at(head_ptr[LQ_IDX_W-1:0], k[LQ_IDX_W:0]);
        end
    end

    always @* begin : commit_slots
        integer i;
        integer k;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            commit_hit[i] = 1'b0;
            for (k = 0; k < 4; k = k + 1) begin
                if ((k < commit_n) && (head_idx[k] == i[LQ_IDX_W-1:0])) begin
                    commit_hit[i] = 1'b1;
                end
            end
        end
    end

    always @* begin : flush_comb
        integer i;

        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            remove[i] = flush_valid && valid_reg[i] && ((tag_reg[i] - head_tag) >= flush_age);
            kept[i]   = valid_reg[i];
        end

        last_idx = {LQ_IDX_W{1'b0}};
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            kept_last[i] = kept[i] && !kept[(i+1)%LQ_DEPTH];
            if (kept_last[i]) begin
                last_idx = last_idx | i[LQ_IDX_W-1:0];
            end
        end

        if (last_idx >= head_ptr[LQ_IDX_W-1:0]) begin
            last_span = {1'b0, last_idx} - {1'b0, head_ptr[LQ_IDX_W-1:0]} + 1'b1;
        end else begin
            last_span = {1'b0, last_idx} + LQ_SIZE - {1'b0, head_ptr[LQ_IDX_W-1:0]} + 1'b1;
        end

        if (!(|kept)) begin
            keep_count = {(LQ_IDX_W + 1) {1'b0}};
        end else if (!(|kept_last)) begin
            keep_count = LQ_SIZE;
        end else begin
            keep_count = last_span;
        end

        new_tail = lq_ptr_add(head_ptr, keep_count);
    end

    // Nothing commits in the cycle after a flush, so the new tail is the head
    // of that cycle plus this count.
    assign flush_keep = keep_count;

    assign flush_tail = new_tail;
    assign head_index = {head_idx[3], head_idx[2], head_idx[1], head_idx[0]};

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
    // Entry control
    // ========================================================================
    reg [LQ_DEPTH-1:0] alloc_hit;
    reg [         1:0] alloc_slot[0:LQ_DEPTH-1];
    reg [LQ_DEPTH-1:0] pred_hit;
    reg [         1:0] pred_slot [0:LQ_DEPTH-1];
    reg [LQ_DEPTH-1:0] wr_hit    [         0:1];

    always @* begin : entry_comb
        integer i;
        integer k;
        integer p;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            alloc_hit[i]  = 1'b0;
            alloc_slot[i] = 2'd0;
            pred_hit[i]   = 1'b0;
            pred_slot[i]  = 2'd0;
            for (k = 0; k < 4; k = k + 1) begin
                if (alloc_valid[k] && !flush_valid &&
                    (alloc_idx[k*LQ_IDX_W+:LQ_IDX_W] == i[LQ_IDX_W-1:0])) begin
                    alloc_hit[i]  = 1'b1;
                    alloc_slot[i] = k[1:0];
                end
                if (pred_valid[k] && (pred_lq_idx[k*LQ_IDX_W+:LQ_IDX_W] == i[LQ_IDX_W-1:0])) begin
                    pred_hit[i]  = 1'b1;
                    pred_slot[i] = k[1:0];
                end
            end

            wr_hit[0][i]  = wr_valid[0] && (wr_at[0] == i[LQ_IDX_W-1:0]);
            wr_hit[1][i]  = wr_valid[1] && (wr_at[1] == i[LQ_IDX_W-1:0]);

            // execution state, latest cause last
            exe_next[i]   = exe_reg[i];
            fault_next[i] = fault_reg[i];
            if (wake_event[i]) begin
                exe_next[i] = EXE_WOKEN;
            end
            if (rei_hit[i]) begin
                exe_next[i] = EXE_PEND;
            end
            if (hop_done && valid_reg[i] && (head_idx[0] == i[LQ_IDX_W-1:0])) begin
                exe_next[i] = EXE_DONE;
            end
            for (p = 0; p < 2; p = p + 1) begin
                if (wr_hit[p][i]) begin
                    if (wr_exec[p]) begin
                        exe_next[i]   = EXE_DONE;
                        fault_next[i] = wr_fault[p];
                    end else if (wr_woken[p]) begin
                        exe_next[i] = EXE_WOKEN;
                    end else begin
                        exe_next[i] = EXE_PARK;
                    end
                end
            end

            pred_valid_next[i] = pred_valid_reg[i];
            if (pred_hit[i]) begin
                pred_valid_next[i] = 1'b1;
            end

            valid_next[i] = valid_reg[i];
            if (commit_hit[i] || remove[i]) begin
                valid_next[i] = 1'b0;
                exe_next[i]   = EXE_PEND;
            end
            if (alloc_hit[i]) begin
                valid_next[i]      = 1'b1;
                exe_next[i]        = EXE_PEND;
                fault_next[i]      = 1'b0;
                pred_valid_next[i] = 1'b0;
            end
        end
    end

    always @(posedge clk) begin : entry_ctrl
        integer i;
        integer p;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            if (rst) begin
                valid_reg[i]      <= 1'b0;
                exe_reg[i]        <= EXE_PEND;
                fault_reg[i]      <= 1'b0;
                pred_valid_reg[i] <= 1'b0;
                pipe_reg[i]       <= 1'b0;
                cause_reg[i]      <= `NB_WAKE_NONE;
                wake_data_reg[i]  <= 1'b0;
                wake_id_reg[i]    <= {WID_W{1'b0}};
            end else begin
                valid_reg[i]      <= valid_next[i];
                exe_reg[i]        <= exe_next[i];
                fault_reg[i]      <= fault_next[i];
                pred_valid_reg[i] <= pred_valid_next[i];

                // wake condition, and the retry timer in the id field
                if (alloc_hit[i]) begin
                    cause_reg[i] <= `NB_WAKE_NONE;
                end
                if ((exe_reg[i] == EXE_PARK) && (cause_reg[i] == `NB_WAKE_L1_RETRY)) begin
                    wake_id_reg[i][3:0] <= wake_id_reg[i][3:0] + 4'd1;
                end
                for (p = 0; p < 2; p = p + 1) begin
                    if (wr_hit[p][i]) begin
                        pipe_reg[i] <= p[0];
                        if (wr_park[p]) begin
                            cause_reg[i]     <= wr_wake[p*`NB_WAKE_W+:`NB_WAKE_W];
                            wake_id_reg[i]   <= wr_park_id[p*WID_W+:WID_W];
                            wake_data_reg[i] <= wr_wake_data[p];
                        end
                    end
                end
            end
        end
    end

    // ========================================================================
    // Entry fields
    // ========================================================================
    always @(posedge clk) begin : entry_fields
        integer i;
        integer p;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            if (alloc_hit[i]) begin
                tag_reg[i]    <= alloc_tag[alloc_slot[i]*`NB_TAG_W+:`NB_TAG_W];
                op_reg[i]     <= alloc_op[alloc_slot[i]*`NB_OP_W+:`NB_OP_W];
                func_reg[i]   <= alloc_func[alloc_slot[i]*`NB_FUNC_W+:`NB_FUNC_W];
                size_reg[i]   <= alloc_size[alloc_slot[i]*`NB_SIZE_W+:`NB_SIZE_W];
                signed_reg[i] <= alloc_signed[alloc_slot[i]];
                aq_reg[i]     <= alloc_aq[alloc_slot[i]];
                rl_reg[i]     <= alloc_rl[alloc_slot[i]];
                ssit_reg[i]   <= alloc_ssit[alloc_slot[i]*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W];
                sq_pos_reg[i] <= alloc_sq_pos[alloc_slot[i]*SQ_PTR_W+:SQ_PTR_W];
                io_reg[i]     <= 1'b0;
            end else if (pred_hit[i]) begin
                pred_sq_reg[i] <= pred_sq_ptr[pred_slot[i]*SQ_PTR_W+:SQ_PTR_W];
            end

            for (p = 0; p < 2; p = p + 1) begin
                if (wr_hit[p][i]) begin
                    pa_reg[i]         <= wr_pa[p*`NB_PA_W+:`NB_PA_W];
                    pa_hi_reg[i]      <= wr_pa_hi[p*`NB_LINE_W+:`NB_LINE_W];
                    io_reg[i]         <= wr_io[p];
                    unres_ssit_reg[i] <= wr_unres_ssit[p*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W];
                end
            end
        end
    end

    // ========================================================================
    // Entry detail at the check pointer
    // ========================================================================
    // Indices past the last entry read as zero. With a depth that is not a
    // power of two, a read past the end of the arrays would be unknown in
    // simulation and free in synthesis.
    wire [     LQ_PADDED*`NB_TAG_W-1:0] padded_tag;
    wire [      LQ_PADDED*`NB_PA_W-1:0] padded_pa;
    wire [    LQ_PADDED*`NB_LINE_W-1:0] padded_pa_hi;
    wire [    LQ_PADDED*`NB_SIZE_W-1:0] padded_size;
    wire [               LQ_PADDED-1:0] padded_signed;
    wire [      LQ_PADDED*SQ_PTR_W-1:0] padded_sq_pos;
    wire [LQ_PADDED*`NB_SSIT_IDX_W-1:0] padded_ssit;
    wire [LQ_PADDED*`NB_SSIT_IDX_W-1:0] padded_unres_ssit;

    genvar s;
    generate
        for (s = 0; s < LQ_PADDED; s = s + 1) begin : g_padded
            if (s < LQ_DEPTH) begin : g_entry
                assign padded_tag[s*`NB_TAG_W+:`NB_TAG_W] = tag_reg[s];
                assign padded_pa[s*`NB_PA_W+:`NB_PA_W] = pa_reg[s];
                assign padded_pa_hi[s*`NB_LINE_W+:`NB_LINE_W] = pa_hi_reg[s];
                assign padded_size[s*`NB_SIZE_W+:`NB_SIZE_W] = size_reg[s];
                assign padded_signed[s] = signed_reg[s];
                assign padded_sq_pos[s*SQ_PTR_W+:SQ_PTR_W] = sq_pos_reg[s];
                assign padded_ssit[s*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W] = ssit_reg[s];
                assign padded_unres_ssit[s*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W] = unres_ssit_reg[s];
            end else begin : g_pad
                assign padded_tag[s*`NB_TAG_W+:`NB_TAG_W] = {`NB_TAG_W{1'b0}};
                assign padded_pa[s*`NB_PA_W+:`NB_PA_W] = {`NB_PA_W{1'b0}};
                assign padded_pa_hi[s*`NB_LINE_W+:`NB_LINE_W] = {`NB_LINE_W{1'b0}};
                assign padded_size[s*`NB_SIZE_W+:`NB_SIZE_W] = {`NB_SIZE_W{1'b0}};
                assign padded_signed[s] = 1'b0;
                assign padded_sq_pos[s*SQ_PTR_W+:SQ_PTR_W] = {SQ_PTR_W{1'b0}};
                assign padded_ssit[s*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W] = {`NB_SSIT_IDX_W{1'b0}};
                assign padded_unres_ssit[s*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W] = {`NB_SSIT_IDX_W{1'b0}};
            end
        end
    endgenerate

    assign det_tag        = padded_tag[det_idx*`NB_TAG_W+:`NB_TAG_W];
    assign det_pa         = padded_pa[det_idx*`NB_PA_W+:`NB_PA_W];
    assign det_pa_hi      = padded_pa_hi[det_idx*`NB_LINE_W+:`NB_LINE_W];
    assign det_size       = padded_size[det_idx*`NB_SIZE_W+:`NB_SIZE_W];
    assign det_signed     = padded_signed[det_idx];
    assign det_sq_pos     = padded_sq_pos[det_idx*SQ_PTR_W+:SQ_PTR_W];
    assign det_ssit       = padded_ssit[det_idx*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W];
    assign det_unres_ssit = padded_unres_ssit[det_idx*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W];

    // ========================================================================
    // Parked-cause counters
    // ========================================================================
    reg [4:0] parked_on;

    always @* begin : parked_comb
        integer i;
        parked_on = 5'd0;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            if (exe_reg[i] == EXE_PARK) begin
                parked_on[0] = parked_on[0] || (cause_reg[i] == `NB_WAKE_STORE);
                parked_on[1] = parked_on[1] || (cause_reg[i] == `NB_WAKE_PRED);
                parked_on[2] = parked_on[2] || (cause_reg[i] == `NB_WAKE_L1_RETRY);
                parked_on[3] = parked_on[3] || (cause_reg[i] == `NB_WAKE_L1_MISS);
                parked_on[4] = parked_on[4] || (cause_reg[i] == `NB_WAKE_TLB);
            end
        end
    end

    assign cnt_wait_st  = parked_on[0];
    assign cnt_pred     = parked_on[1];
    assign cnt_l1_retry = parked_on[2];
    assign cnt_l1_miss  = parked_on[3];
    assign cnt_tlb_miss = parked_on[4];

    // ========================================================================
    // Entry state for the other parts of the queue
    // ========================================================================
    genvar e;
    generate
        for (e = 0; e < LQ_DEPTH; e = e + 1) begin : g_state
            assign entry_parked[e] = (exe_reg[e] == EXE_PARK);
            assign entry_woken[e] = (exe_reg[e] == EXE_WOKEN);
            assign entry_done[e] = (exe_reg[e] == EXE_DONE);
            assign entry_load[e] = (op_reg[e] == `NB_OP_LOAD);
            assign entry_cause[e*`NB_WAKE_W+:`NB_WAKE_W] = cause_reg[e];
            assign entry_wake_id[e*WID_W+:WID_W] = wake_id_reg[e];
            assign entry_tag[e*`NB_TAG_W+:`NB_TAG_W] = tag_reg[e];
            assign entry_op[e*`NB_OP_W+:`NB_OP_W] = op_reg[e];
            assign entry_func[e*`NB_FUNC_W+:`NB_FUNC_W] = func_reg[e];
            assign entry_pa[e*`NB_PA_W+:`NB_PA_W] = pa_reg[e];
            assign entry_pa_hi[e*`NB_LINE_W+:`NB_LINE_W] = pa_hi_reg[e];
            assign entry_size[e*`NB_SIZE_W+:`NB_SIZE_W] = size_reg[e];
            assign entry_sq_pos[e*SQ_PTR_W+:SQ_PTR_W] = sq_pos_reg[e];
            assign entry_pred_sq[e*SQ_PTR_W+:SQ_PTR_W] = pred_sq_reg[e];
        end
    endgenerate

    assign entry_alloc      = alloc_hit;
    assign entry_valid      = valid_reg;
    assign entry_aq         = aq_reg;
    assign entry_rl         = rl_reg;
    assign entry_io         = io_reg;
    assign entry_fault      = fault_reg;
    assign entry_pipe       = pipe_reg;
    assign entry_wake_data  = wake_data_reg;
    assign entry_signed     = signed_reg;
    assign entry_pred_valid = pred_valid_reg;

endmodule
