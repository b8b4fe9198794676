// ============================================================================
// nb_lsu_load_queue_issue.v : load queue wake events and re-issue
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_queue_issue #(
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

    // pointers and flush
    // Only the index bits of the head pointer order the re-issue pick.
    // verilator lint_off UNUSEDSIGNAL
    input wire [ LQ_PTR_W-1:0] head_ptr,
    // verilator lint_on UNUSEDSIGNAL
    input wire [ SQ_PTR_W-1:0] sq_head_ptr,
    input wire [`NB_TAG_W-1:0] head_tag,
    input wire                 flush_valid,
    input wire [`NB_TAG_W-1:0] flush_tag,

    // store-set prediction, one cycle after allocation
    input wire [           3:0] pred_valid,
    input wire [4*LQ_IDX_W-1:0] pred_lq_idx,
    input wire [4*SQ_PTR_W-1:0] pred_sq_ptr,

    // L0 entry read, per pipe
    input  wire [  2*LQ_IDX_W-1:0] l0_idx,
    output wire [2*`NB_SIZE_W-1:0] l0_size,
    output wire [             1:0] l0_signed,
    output wire [  2*`NB_OP_W-1:0] l0_op,
    output wire [  2*SQ_PTR_W-1:0] l0_sq_pos,
    output wire [             1:0] l0_pred_valid,
    output wire [  2*SQ_PTR_W-1:0] l0_pred_sq,

    // re-issue, per pipe
    output wire [             1:0] rei_valid,
    output wire [  2*LQ_IDX_W-1:0] rei_idx,
    output wire [ 2*`NB_TAG_W-1:0] rei_tag,
    output wire [  2*`NB_VA_W-1:0] rei_va,
    output wire [2*`NB_SIZE_W-1:0] rei_size,
    output wire [             1:0] rei_signed,
    output wire [  2*`NB_OP_W-1:0] rei_op,
    output wire [  2*SQ_PTR_W-1:0] rei_sq_pos,
    input  wire [             1:0] rei_accept,

    // L3 entry write, per pipe
    input wire [             1:0] wr_valid,
    input wire [  2*LQ_IDX_W-1:0] wr_idx,
    input wire [             1:0] wr_done,
    input wire [             1:0] wr_fault,
    input wire [2*`NB_WAKE_W-1:0] wr_wake,
    input wire [  2*SQ_PTR_W-1:0] wr_wake_id,
    input wire [             1:0] wr_wake_data,
    input wire [             1:0] wr_wake_now,
    input wire [  2*`NB_VA_W-1:0] wr_va,

    // wake events
    input wire                  ev_fill_valid,
    // With fewer than eight store queue entries the wake id is narrower than
    // an MSHR id, so only its low bits are compared. An early wake is safe.
    // verilator lint_off UNUSEDSIGNAL
    input wire [`NB_MSHR_W-1:0] ev_fill_mshr,
    // verilator lint_on UNUSEDSIGNAL
    input wire                  walk_done,
    input wire                  sq_res_valid,
    input wire [  SQ_PTR_W-1:0] sq_res_ptr,
    input wire                  sq_data_valid,
    input wire [  SQ_IDX_W-1:0] sq_data_idx,

    // entry state
    input wire [           LQ_DEPTH-1:0] entry_parked,
    input wire [           LQ_DEPTH-1:0] entry_woken,
    input wire [           LQ_DEPTH-1:0] entry_pipe,
    input wire [LQ_DEPTH*`NB_WAKE_W-1:0] entry_cause,
    input wire [     LQ_DEPTH*WID_W-1:0] entry_wake_id,
    input wire [           LQ_DEPTH-1:0] entry_wake_data,
    input wire [ LQ_DEPTH*`NB_TAG_W-1:0] entry_tag,
    input wire [  LQ_DEPTH*`NB_OP_W-1:0] entry_op,
    input wire [LQ_DEPTH*`NB_SIZE_W-1:0] entry_size,
    input wire [           LQ_DEPTH-1:0] entry_signed,
    input wire [  LQ_DEPTH*SQ_PTR_W-1:0] entry_sq_pos,
    input wire [           LQ_DEPTH-1:0] entry_pred_valid,
    input wire [  LQ_DEPTH*SQ_PTR_W-1:0] entry_pred_sq,

    // write decode and wake matches
    output wire [         1:0] wr_exec,
    output wire [         1:0] wr_park,
    output wire [         1:0] wr_woken,
    output wire [ 2*WID_W-1:0] wr_park_id,
    output wire [LQ_DEPTH-1:0] wake_event,
    output wire [LQ_DEPTH-1:0] rei_hit
);

    // ========================================================================
    // Constants
    // ========================================================================
    localparam MSHR_CMP_W = (SQ_PTR_W < `NB_MSHR_W) ? SQ_PTR_W : `NB_MSHR_W;
    localparam [3:0] RETRY_LAST = 4'd15;
    localparam LQ_PADDED = 1 << LQ_IDX_W;

    wire [`NB_TAG_W-1:0] flush_age = flush_tag - head_tag;

    // ========================================================================
    // Store queue head movement
    // ========================================================================
    // The store queue head moves by at most one entry a cycle, so a store has
    // left exactly when the head moves off its pointer.
    reg  [ SQ_PTR_W-1:0] sq_head_prev_reg;
    wire                 sq_left_valid = (sq_head_ptr != sq_head_prev_reg);

    always @(posedge clk) begin
        if (rst) begin
            sq_head_prev_reg <= {SQ_PTR_W{1'b0}};
        end else begin
            sq_head_prev_reg <= sq_head_ptr;
        end
    end

    // ========================================================================
    // Wake events
    // ========================================================================
    localparam EVENT_W = MSHR_CMP_W + SQ_IDX_W + 2 * SQ_PTR_W + 6;

    wire [EVENT_W-1:0] wake_events = {
        ev_fill_valid,
        ev_fill_mshr[MSHR_CMP_W-1:0],
        walk_done,
        sq_res_valid,
        sq_res_ptr,
        sq_data_valid,
        sq_data_idx,
        sq_left_valid,
        sq_head_prev_reg,
        flush_valid
    };

    function automatic wake_hit;
        input [`NB_WAKE_W-1:0] cause;
        input [WID_W-1:0] id;
        input on_data;
        input [EVENT_W-1:0] events;
        reg                  fill_v;
        reg [MSHR_CMP_W-1:0] fill_id;
        reg                  walk;
        reg                  res_v;
        reg [  SQ_PTR_W-1:0] res_ptr;
        reg                  data_v;
        reg [  SQ_IDX_W-1:0] data_idx;
        reg                  left_v;
        reg [  SQ_PTR_W-1:0] left_ptr;
        reg                  flush;
        begin
            {fill_v, fill_id, walk, res_v, res_ptr, data_v, data_idx, left_v, left_ptr, flush} = events;
            case (cause)
                `NB_WAKE_L1_MISS: begin
                    wake_hit = fill_v && (id[MSHR_CMP_W-1:0] == fill_id);
                end
                `NB_WAKE_L1_RETRY: begin
                    wake_hit = fill_v || (id[3:0] == RETRY_LAST);
                end
                `NB_WAKE_TLB: begin
                    wake_hit = walk;
                end
                `NB_WAKE_STORE: begin
                    if (on_data) begin
                        wake_hit = data_v && (id[SQ_IDX_W-1:0] == data_idx);
                    end else begin
                        wake_hit = left_v && (id[SQ_PTR_W-1:0] == left_ptr);
                    end
                end
                // A flush may remove the predicted store, so every flush wakes
                `NB_WAKE_PRED: begin
                    wake_hit = flush || (res_v && (id[SQ_PTR_W-1:0] == res_ptr)) ||
                               (left_v && (id[SQ_PTR_W-1:0] == left_ptr));
                end
                default: begin
                    wake_hit = 1'b0;
                end
            endcase
        end
    endfunction

    // ========================================================================
    // L3 write decode
    // ========================================================================
    reg [  LQ_IDX_W-1:0] wr_at      [0:1];
    reg [           1:0] wr_exec_r;
    reg [           1:0] wr_park_r;
    reg [           1:0] wr_woken_r;
    reg [     WID_W-1:0] wr_id      [0:1];
    reg [`NB_WAKE_W-1:0] wr_cause   [0:1];
    reg [           1:0] wr_hit_now;

    always @* begin : wr_decode
        integer p;
        for (p = 0; p < 2; p = p + 1) begin
            wr_at[p]     = wr_idx[p*LQ_IDX_W+:LQ_IDX_W];
            wr_exec_r[p] = wr_valid[p] && (wr_done[p] || wr_fault[p]);
            wr_park_r[p] = wr_valid[p] && !wr_done[p] && !wr_fault[p];
            wr_cause[p]  = wr_wake[p*`NB_WAKE_W+:`NB_WAKE_W];

            // the retry timer starts from zero in the id field
            wr_id[p]     = {WID_W{1'b0}};
            if (wr_cause[p] != `NB_WAKE_L1_RETRY) begin
                wr_id[p][SQ_PTR_W-1:0] = wr_wake_id[p*SQ_PTR_W+:SQ_PTR_W];
            end

            wr_hit_now[p] = wake_hit(wr_cause[p], wr_id[p], wr_wake_data[p], wake_events);
            wr_woken_r[p] = (wr_cause[p] != `NB_WAKE_HEAD) && (wr_wake_now[p] || wr_hit_now[p]);
        end
    end

    assign wr_exec    = wr_exec_r;
    assign wr_park    = wr_park_r;
    assign wr_woken   = wr_woken_r;
    assign wr_park_id = {wr_id[1], wr_id[0]};

    // ========================================================================
    // Re-issue address
    // ========================================================================
    reg [`NB_VA_W-1:0] va_reg[0:LQ_DEPTH-1];

    always @(posedge clk) begin : entry_va
        integer i;
        integer p;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            for (p = 0; p < 2; p = p + 1) begin
                if (wr_valid[p] && (wr_at[p] == i[LQ_IDX_W-1:0])) begin
                    va_reg[i] <= wr_va[p*`NB_VA_W+:`NB_VA_W];
                end
            end
        end
    end

    // ========================================================================
    // Re-issue selection
    // ========================================================================
    reg [           1:0] rei_valid_reg;
    reg [           1:0] rei_valid_next;
    reg [  LQ_IDX_W-1:0] rei_idx_reg    [0:1];
    reg [ `NB_TAG_W-1:0] rei_tag_reg    [0:1];
    reg [  `NB_VA_W-1:0] rei_va_reg     [0:1];
    reg [`NB_SIZE_W-1:0] rei_size_reg   [0:1];
    reg [           1:0] rei_signed_reg;
    reg [  `NB_OP_W-1:0] rei_op_reg     [0:1];
    reg [  SQ_PTR_W-1:0] rei_sq_pos_reg [0:1];

    reg [  LQ_DEPTH-1:0] from_head;
    reg [  LQ_DEPTH-1:0] woken_vec      [0:1];
    reg [  LQ_DEPTH-1:0] woken_upper    [0:1];
    reg [  LQ_DEPTH-1:0] pick_pool      [0:1];
    reg [  LQ_DEPTH-1:0] ahead_of_held  [0:1];
    reg [           1:0] held_upper;
    reg [           1:0] pick_older;
    reg [  LQ_DEPTH-1:0] pick_hot       [0:1];
    reg [           1:0] pick_any;
    reg [           1:0] pick_load;
    reg [           1:0] rei_gone;
    reg [           1:0] rei_take;
    reg [  LQ_IDX_W-1:0] pick_idx       [0:1];
    reg [ `NB_TAG_W-1:0] pick_tag       [0:1];
    reg [  `NB_VA_W-1:0] pick_va        [0:1];
    reg [`NB_SIZE_W-1:0] pick_size      [0:1];
    reg [           1:0] pick_signed;
    reg [  `NB_OP_W-1:0] pick_op        [0:1];
    reg [  SQ_PTR_W-1:0] pick_sq_pos    [0:1];

    // Kept apart from the pick, because the pipe may form its accept from
    // the offer.
    always @* begin : rei_flush
        integer p;
        for (p = 0; p < 2; p = p + 1) begin
            rei_gone[p] = flush_valid && ((rei_tag_reg[p] - head_tag) >= flush_age);
        end
    end

    always @* begin : rei_comb
        integer i;
        integer p;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            from_head[i] = (i[LQ_IDX_W-1:0] >= head_ptr[LQ_IDX_W-1:0]);
        end

        for (p = 0; p < 2; p = p + 1) begin
            rei_take[p] = rei_valid_reg[p] && !rei_gone[p] && rei_accept[p];

            // oldest woken entry of this pipe, not the one already held
            for (i = 0; i < LQ_DEPTH; i = i + 1) begin
                woken_vec[p][i] = entry_woken[i] && (entry_pipe[i] == p[0]) &&
                                  !(rei_valid_reg[p] && (rei_idx_reg[p] == i[LQ_IDX_W-1:0]));
            end
            woken_upper[p] = woken_vec[p] & from_head;
            pick_pool[p]   = (|woken_upper[p]) ? woken_upper[p] : woken_vec[p];
            pick_hot[p]    = pick_pool[p] & (~pick_pool[p] + {{(LQ_DEPTH - 1) {1'b0}}, 1'b1});
            pick_any[p]    = |woken_vec[p];

            // An offer the pipe has not taken gives way to an older woken
            // entry, found from the held index alone so the pick stays off
            // this path.
            held_upper[p]  = (rei_idx_reg[p] >= head_ptr[LQ_IDX_W-1:0]);
            for (i = 0; i < LQ_DEPTH; i = i + 1) begin
                ahead_of_held[p][i] = (from_head[i] && !held_upper[p]) ||
                                     ((from_head[i] == held_upper[p]) &&
                                      (i[LQ_IDX_W-1:0] < rei_idx_reg[p]));
            end
            pick_older[p]  = rei_valid_reg[p] && (|(woken_vec[p] & ahead_of_held[p]));

            // one-hot payload read
            pick_idx[p]    = {LQ_IDX_W{1'b0}};
            pick_tag[p]    = {`NB_TAG_W{1'b0}};
            pick_va[p]     = {`NB_VA_W{1'b0}};
            pick_size[p]   = {`NB_SIZE_W{1'b0}};
            pick_signed[p] = 1'b0;
            pick_op[p]     = {`NB_OP_W{1'b0}};
            pick_sq_pos[p] = {SQ_PTR_W{1'b0}};
            for (i = 0; i < LQ_DEPTH; i = i + 1) begin
                if (pick_hot[p][i]) begin
                    pick_idx[p]    = pick_idx[p] | i[LQ_IDX_W-1:0];
                    pick_tag[p]    = pick_tag[p] | entry_tag[i*`NB_TAG_W+:`NB_TAG_W];
                    pick_va[p]     = pick_va[p] | va_reg[i];
                    pick_size[p]   = pick_size[p] | entry_size[i*`NB_SIZE_W+:`NB_SIZE_W];
                    pick_signed[p] = pick_signed[p] | entry_signed[i];
                    pick_op[p]     = pick_op[p] | entry_op[i*`NB_OP_W+:`NB_OP_W];
                    pick_sq_pos[p] = pick_sq_pos[p] | entry_sq_pos[i*SQ_PTR_W+:SQ_PTR_W];
                end
            end

            // Nothing is picked in a flush cycle, because the pick is not
            // checked against the flush tag.
            pick_load[p] = !flush_valid && pick_any[p] &&
                           (!rei_valid_reg[p] || rei_take[p] || pick_older[p]);
            if (pick_load[p]) begin
                rei_valid_next[p] = 1'b1;
            end else if (rei_take[p] || rei_gone[p]) begin
                rei_valid_next[p] = 1'b0;
            end else begin
                rei_valid_next[p] = rei_valid_reg[p];
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            rei_valid_reg <= 2'b00;
        end else begin
            rei_valid_reg <= rei_valid_next;
        end
    end

    always @(posedge clk) begin : rei_load
        integer p;
        for (p = 0; p < 2; p = p + 1) begin
            if (pick_load[p]) begin
                rei_idx_reg[p]    <= pick_idx[p];
                rei_tag_reg[p]    <= pick_tag[p];
                rei_va_reg[p]     <= pick_va[p];
                rei_size_reg[p]   <= pick_size[p];
                rei_signed_reg[p] <= pick_signed[p];
                rei_op_reg[p]     <= pick_op[p];
                rei_sq_pos_reg[p] <= pick_sq_pos[p];
            end
        end
    end

    // ========================================================================
    // Parked entries and re-issue takes
    // ========================================================================
    reg [LQ_DEPTH-1:0] wake_event_r;
    reg [LQ_DEPTH-1:0] rei_hit_r;

    always @* begin : entry_wake
        integer i;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            rei_hit_r[i]    = (rei_take[0] && (rei_idx_reg[0] == i[LQ_IDX_W-1:0])) ||
                              (rei_take[1] && (rei_idx_reg[1] == i[LQ_IDX_W-1:0]));
            wake_event_r[i] = entry_parked[i] && wake_hit(
                entry_cause[i*`NB_WAKE_W+:`NB_WAKE_W],
                entry_wake_id[i*WID_W+:WID_W],
                entry_wake_data[i],
                wake_events
            );
        end
    end

    assign wake_event = wake_event_r;
    assign rei_hit    = rei_hit_r;

    // ========================================================================
    // Entry fields padded to every index value
    // ========================================================================
    // Indices past the last entry read as zero. With a depth that is not a
    // power of two, a select past the end of the entry vectors would be
    // unknown in simulation and free in synthesis.
    wire [LQ_PADDED*`NB_SIZE_W-1:0] padded_size;
    wire [           LQ_PADDED-1:0] padded_signed;
    wire [  LQ_PADDED*`NB_OP_W-1:0] padded_op;
    wire [  LQ_PADDED*SQ_PTR_W-1:0] padded_sq_pos;
    wire [           LQ_PADDED-1:0] padded_pred_valid;
    wire [  LQ_PADDED*SQ_PTR_W-1:0] padded_pred_sq;

    assign padded_size[LQ_DEPTH*`NB_SIZE_W-1:0]  = entry_size;
    assign padded_signed[LQ_DEPTH-1:0]           = entry_signed;
    assign padded_op[LQ_DEPTH*`NB_OP_W-1:0]      = entry_op;
    assign padded_sq_pos[LQ_DEPTH*SQ_PTR_W-1:0]  = entry_sq_pos;
    assign padded_pred_valid[LQ_DEPTH-1:0]       = entry_pred_valid;
    assign padded_pred_sq[LQ_DEPTH*SQ_PTR_W-1:0] = entry_pred_sq;

    generate
        if (LQ_PADDED > LQ_DEPTH) begin : g_pad
            localparam PAD = LQ_PADDED - LQ_DEPTH;

            assign padded_size[LQ_DEPTH*`NB_SIZE_W+:PAD*`NB_SIZE_W] = {(PAD * `NB_SIZE_W) {1'b0}};
            assign padded_signed[LQ_DEPTH+:PAD] = {PAD{1'b0}};
            assign padded_op[LQ_DEPTH*`NB_OP_W+:PAD*`NB_OP_W] = {(PAD * `NB_OP_W) {1'b0}};
            assign padded_sq_pos[LQ_DEPTH*SQ_PTR_W+:PAD*SQ_PTR_W] = {(PAD * SQ_PTR_W) {1'b0}};
            assign padded_pred_valid[LQ_DEPTH+:PAD] = {PAD{1'b0}};
            assign padded_pred_sq[LQ_DEPTH*SQ_PTR_W+:PAD*SQ_PTR_W] = {(PAD * SQ_PTR_W) {1'b0}};
        end
    endgenerate

    // ========================================================================
    // L0 entry read
    // ========================================================================
    reg [2*`NB_SIZE_W-1:0] l0_size_r;
    reg [             1:0] l0_signed_r;
    reg [  2*`NB_OP_W-1:0] l0_op_r;
    reg [  2*SQ_PTR_W-1:0] l0_sq_pos_r;
    reg [             1:0] l0_pred_valid_r;
    reg [  2*SQ_PTR_W-1:0] l0_pred_sq_r;

    // A prediction written in the read cycle is passed straight through
    always @* begin : l0_comb
        integer                k;
        integer                p;
        reg     [LQ_IDX_W-1:0] l0_at;
        for (p = 0; p < 2; p = p + 1) begin
            l0_at                               = l0_idx[p*LQ_IDX_W+:LQ_IDX_W];
            l0_size_r[p*`NB_SIZE_W+:`NB_SIZE_W] = padded_size[l0_at*`NB_SIZE_W+:`NB_SIZE_W];
            l0_signed_r[p]                      = padded_signed[l0_at];
            l0_op_r[p*`NB_OP_W+:`NB_OP_W]       = padded_op[l0_at*`NB_OP_W+:`NB_OP_W];
            l0_sq_pos_r[p*SQ_PTR_W+:SQ_PTR_W]   = padded_sq_pos[l0_at*SQ_PTR_W+:SQ_PTR_W];
            l0_pred_valid_r[p]                  = padded_pred_valid[l0_at];
            l0_pred_sq_r[p*SQ_PTR_W+:SQ_PTR_W]  = padded_pred_sq[l0_at*SQ_PTR_W+:SQ_PTR_W];
            for (k = 0; k < 4; k = k + 1) begin
                if (pred_valid[k] && (pred_lq_idx[k*LQ_IDX_W+:LQ_IDX_W] == l0_at)) begin
                    l0_pred_valid_r[p]                 = 1'b1;
                    l0_pred_sq_r[p*SQ_PTR_W+:SQ_PTR_W] = pred_sq_ptr[k*SQ_PTR_W+:SQ_PTR_W];
                end
            end
        end
    end

    assign l0_size       = l0_size_r;
    assign l0_signed     = l0_signed_r;
    assign l0_op         = l0_op_r;
    assign l0_sq_pos     = l0_sq_pos_r;
    assign l0_pred_valid = l0_pred_valid_r;
    assign l0_pred_sq    = l0_pred_sq_r;

    // ========================================================================
    // Re-issue outputs
    // ========================================================================
    // A re-issue that the flush of this cycle removes is not offered
    // Not gated by a flush, so the pipe's issue ready stays a registered
    // value. The pipe drops a flushed re-issue by its own tag check.
    assign rei_valid     = rei_valid_reg;
    assign rei_idx       = {rei_idx_reg[1], rei_idx_reg[0]};
    assign rei_tag       = {rei_tag_reg[1], rei_tag_reg[0]};
    assign rei_va        = {rei_va_reg[1], rei_va_reg[0]};
    assign rei_size      = {rei_size_reg[1], rei_size_reg[0]};
    assign rei_signed    = rei_signed_reg;
    assign rei_op        = {rei_op_reg[1], rei_op_reg[0]};
    assign rei_sq_pos    = {rei_sq_pos_reg[1], rei_sq_pos_reg[0]};

endmodule
