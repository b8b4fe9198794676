// ============================================================================
// nb_lsu_load_queue.v : load queue entries, parking and re-issue
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_queue #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter EPOCH_W  = `NB_EPOCH_W,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_PTR_W = SQ_IDX_W + 1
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
    input  wire [   LQ_PTR_W-1:0] head_ptr,
    input  wire [   LQ_PTR_W-1:0] tail_ptr,
    input  wire [            2:0] commit_n,
    input  wire [   SQ_PTR_W-1:0] sq_head_ptr,
    input  wire [  `NB_TAG_W-1:0] head_tag,
    input  wire                   flush_valid,
    input  wire [  `NB_TAG_W-1:0] flush_tag,
    output wire [     LQ_IDX_W:0] flush_keep,
    output wire [4*`NB_TAG_W-1:0] head_tags,
    output wire [            3:0] head_valid,
    input  wire [   LQ_PTR_W-1:0] chk_ptr,
    output wire [            2:0] ready_n,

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
    input wire [                 1:0] wr_valid,
    input wire [      2*LQ_IDX_W-1:0] wr_idx,
    input wire [                 1:0] wr_done,
    input wire [                 1:0] wr_fault,
    input wire [    2*`NB_WAKE_W-1:0] wr_wake,
    input wire [      2*SQ_PTR_W-1:0] wr_wake_id,
    input wire [                 1:0] wr_wake_data,
    input wire [                 1:0] wr_wake_now,
    input wire [      2*`NB_VA_W-1:0] wr_va,
    input wire [      2*`NB_PA_W-1:0] wr_pa,
    input wire [    2*`NB_LINE_W-1:0] wr_pa_hi,
    input wire [                 1:0] wr_split,
    input wire [                 1:0] wr_io,
    input wire [      2*`NB_XLEN-1:0] wr_value,
    input wire [                 1:0] wr_unres,
    input wire [2*`NB_SSIT_IDX_W-1:0] wr_unres_ssit,
    input wire [       2*EPOCH_W-1:0] wr_snoop0,
    input wire [       2*EPOCH_W-1:0] wr_snoop1,
    input wire [  2*`NB_BUCKET_W-1:0] wr_bucket0,
    input wire [  2*`NB_BUCKET_W-1:0] wr_bucket1,
    input wire [       2*EPOCH_W-1:0] wr_fill,
    input wire [       2*EPOCH_W-1:0] wr_rpl,
    input wire [                 1:0] wr_wrapped,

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
    input wire                  any_wrap,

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

    // detail of the entry at chk_ptr
    output wire [     `NB_TAG_W-1:0] det_tag,
    output wire [      `NB_PA_W-1:0] det_pa,
    output wire [    `NB_LINE_W-1:0] det_pa_hi,
    output wire [    `NB_SIZE_W-1:0] det_size,
    output wire                      det_signed,
    output wire [      SQ_PTR_W-1:0] det_sq_pos,
    output wire [`NB_SSIT_IDX_W-1:0] det_ssit,
    output wire [`NB_SSIT_IDX_W-1:0] det_unres_ssit,

    // premature value read, data one cycle later
    input  wire                val_rd_en,
    input  wire [LQ_IDX_W-1:0] val_rd_idx,
    output wire [`NB_XLEN-1:0] val_rd_data,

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
    input  wire                  hop_done,

    // counters: loads committed, and cycles with a load parked on each cause
    output wire [2:0] cnt_ld_commit,
    output wire       cnt_wait_st,
    output wire       cnt_pred,
    output wire       cnt_l1_retry,
    output wire       cnt_l1_miss,
    output wire       cnt_tlb_miss
);

    // ========================================================================
    // Constants
    // ========================================================================
    localparam [LQ_IDX_W:0] LQ_SIZE = LQ_DEPTH[LQ_IDX_W:0];
    localparam WID_W = (SQ_PTR_W > 4) ? SQ_PTR_W : 4;
    localparam MSHR_CMP_W = (SQ_PTR_W < `NB_MSHR_W) ? SQ_PTR_W : `NB_MSHR_W;
    localparam [3:0] RETRY_LAST = 4'd15;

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
    reg  [      LQ_DEPTH-1:0] bank_reg;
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
    reg  [      `NB_VA_W-1:0] va_reg                           [0:LQ_DEPTH-1];
    reg  [      `NB_PA_W-1:0] pa_reg                           [0:LQ_DEPTH-1];
    reg  [    `NB_LINE_W-1:0] pa_hi_reg                        [0:LQ_DEPTH-1];
    reg  [      LQ_DEPTH-1:0] split_reg;
    reg  [      LQ_DEPTH-1:0] io_reg;
    reg  [      LQ_DEPTH-1:0] unres_reg;
    reg  [`NB_SSIT_IDX_W-1:0] unres_ssit_reg                   [0:LQ_DEPTH-1];
    reg  [      LQ_DEPTH-1:0] reord_reg;
    reg  [      LQ_DEPTH-1:0] wrapped_reg;
    reg  [       EPOCH_W-1:0] snoop0_reg                       [0:LQ_DEPTH-1];
    reg  [       EPOCH_W-1:0] snoop1_reg                       [0:LQ_DEPTH-1];
    reg  [  `NB_BUCKET_W-1:0] bucket0_reg                      [0:LQ_DEPTH-1];
    reg  [  `NB_BUCKET_W-1:0] bucket1_reg                      [0:LQ_DEPTH-1];
    reg  [       EPOCH_W-1:0] fill_reg                         [0:LQ_DEPTH-1];
    reg  [       EPOCH_W-1:0] rpl_reg                          [0:LQ_DEPTH-1];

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
    // last kept entry instead of a population count.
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
            kept[i]   = valid_reg[i] && !remove[i];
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

    // The count includes entries that commit in the flush cycle, so the new
    // tail is the head of the flush cycle plus this count.
    assign flush_keep = keep_count;

    // ========================================================================
    // Store queue head movement
    // ========================================================================
    // The store queue head moves by at most one entry a cycle, so a store has
    // left exactly when the head moves off its pointer.
    reg  [SQ_PTR_W-1:0] sq_head_prev_reg;
    wire                sq_left_valid = (sq_head_ptr != sq_head_prev_reg);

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
    reg [           1:0] wr_exec;
    reg [           1:0] wr_park;
    reg [           1:0] wr_woken;
    reg [     WID_W-1:0] wr_id      [0:1];
    reg [`NB_WAKE_W-1:0] wr_cause   [0:1];
    reg [           1:0] wr_hit_now;

    always @* begin : wr_decode
        integer p;
        for (p = 0; p < 2; p = p + 1) begin
            wr_at[p]    = wr_idx[p*LQ_IDX_W+:LQ_IDX_W];
            wr_exec[p]  = wr_valid[p] && (wr_done[p] || wr_fault[p]);
            wr_park[p]  = wr_valid[p] && !wr_done[p] && !wr_fault[p];
            wr_cause[p] = wr_wake[p*`NB_WAKE_W+:`NB_WAKE_W];

            // the retry timer starts from zero in the id field
            wr_id[p]    = {WID_W{1'b0}};
            if (wr_cause[p] != `NB_WAKE_L1_RETRY) begin
                wr_id[p][SQ_PTR_W-1:0] = wr_wake_id[p*SQ_PTR_W+:SQ_PTR_W];
            end

            wr_hit_now[p] = wake_hit(wr_cause[p], wr_id[p], wr_wake_data[p], wake_events);
            wr_woken[p]   = (wr_cause[p] != `NB_WAKE_HEAD) && (wr_wake_now[p] || wr_hit_now[p]);
        end
    end

    // ========================================================================
    // Ordering pointer
    // ========================================================================
    reg  [LQ_PTR_W-1:0] ord_ptr_reg;
    reg  [LQ_PTR_W-1:0] ord_ptr_next;
    reg  [LQ_IDX_W-1:0] ord_idx                                       [0:3];
    reg  [         3:0] ord_old;
    reg  [         3:0] ord_exec;
    reg  [         3:0] ord_exec_pipe                                 [0:1];
    reg  [  LQ_IDX_W:0] ord_step;
    reg  [         1:0] wr_reord;
    reg                 ord_run;
    reg  [         3:0] ord_run_pipe                                  [0:1];
    wire [  LQ_IDX_W:0] ord_room = lq_ptr_dist(tail_ptr, ord_ptr_reg);

    always @* begin : ord_comb
        integer k;
        integer p;
        for (k = 0; k < 4; k = k + 1) begin
            ord_idx[k] = lq_idx_at(ord_ptr_reg[LQ_IDX_W-1:0], k[LQ_IDX_W:0]);
            ord_old[k] = (exe_reg[ord_idx[k]] == EXE_DONE);
            ord_exec_pipe[0][k] = wr_exec[0] && (wr_at[0] == ord_idx[k]);
            ord_exec_pipe[1][k] = wr_exec[1] && (wr_at[1] == ord_idx[k]);
            ord_exec[k]         = (k < ord_room) &&
                                  (ord_old[k] || ord_exec_pipe[0][k] || ord_exec_pipe[1][k] ||
                                   (hop_done && (head_idx[0] == ord_idx[k])));
        end

        // leading executed entries, this cycle's writes included
        ord_step = {(LQ_IDX_W + 1) {1'b0}};
        ord_run  = 1'b1;
        for (k = 0; k < 4; k = k + 1) begin
            ord_run = ord_run && ord_exec[k];
            if (ord_run) begin
                ord_step = ord_step + 1'b1;
            end
        end

        ord_ptr_next = lq_ptr_add(ord_ptr_reg, ord_step);
        if (flush_valid && (lq_ptr_dist(ord_ptr_next, head_ptr) > keep_count)) begin
            ord_ptr_next = new_tail;
        end

        // A done write is in order when every entry from the ordering
        // pointer up to it has executed, counting a done write of the other
        // pipe in the same cycle. A head op completing now does not count,
        // and a write more than three entries past the pointer is taken as
        // reordered.
        for (p = 0; p < 2; p = p + 1) begin
            ord_run_pipe[p][0] = 1'b1;
            for (k = 1; k < 4; k = k + 1) begin
                ord_run_pipe[p][k] = ord_run_pipe[p][k-1] &&
                                     (ord_old[k-1] || ord_exec_pipe[1-p][k-1]);
            end
            wr_reord[p] = 1'b1;
            for (k = 0; k < 4; k = k + 1) begin
                if ((wr_at[p] == ord_idx[k]) && ord_run_pipe[p][k]) begin
                    wr_reord[p] = 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            ord_ptr_reg <= {LQ_PTR_W{1'b0}};
        end else begin
            ord_ptr_reg <= ord_ptr_next;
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
                woken_vec[p][i] = (exe_reg[i] == EXE_WOKEN) && (pipe_reg[i] == p[0]) &&
                                  !(rei_valid_reg[p] && (rei_idx_reg[p] == i[LQ_IDX_W-1:0]));
            end
            woken_upper[p] = woken_vec[p] & from_head;
            pick_pool[p]   = (|woken_upper[p]) ? woken_upper[p] : woken_vec[p];
            pick_hot[p]    = pick_pool[p] & (~pick_pool[p] + {{(LQ_DEPTH - 1) {1'b0}}, 1'b1});
            pick_any[p]    = |woken_vec[p];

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
                    pick_tag[p]    = pick_tag[p] | tag_reg[i];
                    pick_va[p]     = pick_va[p] | va_reg[i];
                    pick_size[p]   = pick_size[p] | size_reg[i];
                    pick_signed[p] = pick_signed[p] | signed_reg[i];
                    pick_op[p]     = pick_op[p] | op_reg[i];
                    pick_sq_pos[p] = pick_sq_pos[p] | sq_pos_reg[i];
                end
            end

            // Nothing is picked in a flush cycle, because the pick is not
            // checked against the flush tag.
            pick_load[p] = !flush_valid && pick_any[p] && (!rei_valid_reg[p] || rei_take[p]);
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
    // Entry control
    // ========================================================================
    reg [LQ_DEPTH-1:0] alloc_hit;
    reg [         1:0] alloc_slot [0:LQ_DEPTH-1];
    reg [LQ_DEPTH-1:0] pred_hit;
    reg [         1:0] pred_slot  [0:LQ_DEPTH-1];
    reg [LQ_DEPTH-1:0] wr_hit     [         0:1];
    reg [LQ_DEPTH-1:0] wake_event;
    reg [LQ_DEPTH-1:0] rei_hit;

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

            wr_hit[0][i] = wr_valid[0] && (wr_at[0] == i[LQ_IDX_W-1:0]);
            wr_hit[1][i] = wr_valid[1] && (wr_at[1] == i[LQ_IDX_W-1:0]);
            rei_hit[i]   = (rei_take[0] && (rei_idx_reg[0] == i[LQ_IDX_W-1:0])) ||
                           (rei_take[1] && (rei_idx_reg[1] == i[LQ_IDX_W-1:0]));
            wake_event[i] = (exe_reg[i] == EXE_PARK) &&
                wake_hit(cause_reg[i], wake_id_reg[i], wake_data_reg[i], wake_events);

            // execution state, latest cause last
            exe_next[i] = exe_reg[i];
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
                            wake_id_reg[i]   <= wr_id[p];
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
                split_reg[i]  <= 1'b0;
                unres_reg[i]  <= 1'b0;
                reord_reg[i]  <= 1'b0;
            end else if (pred_hit[i]) begin
                pred_sq_reg[i] <= pred_sq_ptr[pred_slot[i]*SQ_PTR_W+:SQ_PTR_W];
            end

            for (p = 0; p < 2; p = p + 1) begin
                if (wr_hit[p][i]) begin
                    va_reg[i]         <= wr_va[p*`NB_VA_W+:`NB_VA_W];
                    pa_reg[i]         <= wr_pa[p*`NB_PA_W+:`NB_PA_W];
                    pa_hi_reg[i]      <= wr_pa_hi[p*`NB_LINE_W+:`NB_LINE_W];
                    split_reg[i]      <= wr_split[p];
                    io_reg[i]         <= wr_io[p];
                    unres_reg[i]      <= wr_unres[p];
                    unres_ssit_reg[i] <= wr_unres_ssit[p*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W];
                    reord_reg[i]      <= wr_reord[p];
                    snoop0_reg[i]     <= wr_snoop0[p*EPOCH_W+:EPOCH_W];
                    snoop1_reg[i]     <= wr_snoop1[p*EPOCH_W+:EPOCH_W];
                    bucket0_reg[i]    <= wr_bucket0[p*`NB_BUCKET_W+:`NB_BUCKET_W];
                    bucket1_reg[i]    <= wr_bucket1[p*`NB_BUCKET_W+:`NB_BUCKET_W];
                    fill_reg[i]       <= wr_fill[p*EPOCH_W+:EPOCH_W];
                    rpl_reg[i]        <= wr_rpl[p*EPOCH_W+:EPOCH_W];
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
                bank_reg[i]    <= 1'b0;
            end else begin
                if (alloc_hit[i]) begin
                    wrapped_reg[i] <= 1'b0;
                end else if (any_wrap && (exe_reg[i] == EXE_DONE)) begin
                    wrapped_reg[i] <= 1'b1;
                end
                for (p = 0; p < 2; p = p + 1) begin
                    if (wr_hit[p][i]) begin
                        wrapped_reg[i] <= wr_wrapped[p] || any_wrap;
                        if (wr_done[p] && !wr_fault[p]) begin
                            bank_reg[i] <= p[0];
                        end
                    end
                end
            end
        end
    end

    // ========================================================================
    // Premature values
    // ========================================================================
    wire [`NB_XLEN-1:0] bank_data    [0:1];
    reg                 val_bank_reg;

    genvar g;
    generate
        for (g = 0; g < 2; g = g + 1) begin : g_bank
            nb_ram_1r1w #(
                .DEPTH(LQ_DEPTH),
                .WIDTH(`NB_XLEN)
            ) u_value_ram (
                .clk    (clk),
                .wr_en  (wr_valid[g] && wr_done[g] && !wr_fault[g]),
                .wr_addr(wr_at[g]),
                .wr_data(wr_value[g*`NB_XLEN+:`NB_XLEN]),
                .rd_en  (val_rd_en),
                .rd_addr(val_rd_idx),
                .rd_data(bank_data[g])
            );
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            val_bank_reg <= 1'b0;
        end else if (val_rd_en) begin
            val_bank_reg <= bank_reg[val_rd_idx];
        end
    end

    assign val_rd_data = val_bank_reg ? bank_data[1] : bank_data[0];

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
            l0_size_r[p*`NB_SIZE_W+:`NB_SIZE_W] = size_reg[l0_at];
            l0_signed_r[p]                      = signed_reg[l0_at];
            l0_op_r[p*`NB_OP_W+:`NB_OP_W]       = op_reg[l0_at];
            l0_sq_pos_r[p*SQ_PTR_W+:SQ_PTR_W]   = sq_pos_reg[l0_at];
            l0_pred_valid_r[p]                  = pred_valid_reg[l0_at];
            l0_pred_sq_r[p*SQ_PTR_W+:SQ_PTR_W]  = pred_sq_reg[l0_at];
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
            head_tags_r[k*`NB_TAG_W+:`NB_TAG_W] = tag_reg[head_idx[k]];
            head_valid_r[k]                     = valid_reg[head_idx[k]];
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
            if ((k < commit_n) && (op_reg[head_idx[k]] == `NB_OP_LOAD)) begin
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
    wire [`NB_OP_W-1:0] hd_op_w = op_reg[hd_at];
    wire                       hd_no_issue = (hd_op_w == `NB_OP_SC) || (hd_op_w == `NB_OP_AMO) ||
                                             (hd_op_w == `NB_OP_FENCE) ||
                                             (hd_op_w == `NB_OP_FENCE_TSO);

    assign hd_valid = valid_reg[hd_at];
    assign hd_tag = tag_reg[hd_at];
    assign hd_op = hd_op_w;
    assign hd_func = func_reg[hd_at];
    assign hd_size = size_reg[hd_at];
    assign hd_signed = signed_reg[hd_at];
    assign hd_aq = aq_reg[hd_at];
    assign hd_rl = rl_reg[hd_at];
    assign hd_pa = pa_reg[hd_at];
    assign hd_io = io_reg[hd_at];
    assign hd_fault = fault_reg[hd_at];
    assign hd_wait   = valid_reg[hd_at] &&
                       ((hd_no_issue && (exe_reg[hd_at] != EXE_DONE)) ||
                        ((exe_reg[hd_at] == EXE_PARK) && (cause_reg[hd_at] == `NB_WAKE_HEAD)));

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
                    win_done_r[k] = win_done_r[k] | (exe_reg[i] == EXE_DONE);
                    win_op_load[k] = win_op_load[k] | (op_reg[i] == `NB_OP_LOAD);
                    win_io[k] = win_io[k] | io_reg[i];
                    win_fault[k] = win_fault[k] | fault_reg[i];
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

    assign win_valid      = win_valid_r;
    assign win_done       = win_done_r;
    assign win_nocheck    = win_nocheck_r;
    assign win_reord      = win_reord_r;
    assign win_unres      = win_unres_r;
    assign win_wrapped    = win_wrapped_r;
    assign win_split      = win_split_r;
    assign win_snoop0     = win_snoop0_r;
    assign win_snoop1     = win_snoop1_r;
    assign win_bucket0    = win_bucket0_r;
    assign win_bucket1    = win_bucket1_r;
    assign win_fill       = win_fill_r;
    assign win_rpl        = win_rpl_r;

    assign det_tag        = tag_reg[win_at[0]];
    assign det_pa         = pa_reg[win_at[0]];
    assign det_pa_hi      = pa_hi_reg[win_at[0]];
    assign det_size       = size_reg[win_at[0]];
    assign det_signed     = signed_reg[win_at[0]];
    assign det_sq_pos     = sq_pos_reg[win_at[0]];
    assign det_ssit       = ssit_reg[win_at[0]];
    assign det_unres_ssit = unres_ssit_reg[win_at[0]];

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

endmodule
