// ============================================================================
// nb_lsu_load_queue.v : load queue entries, parking and re-issue
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_queue #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter EPOCH_W = `NB_EPOCH_W,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_PTR_W = SQ_IDX_W + 1,
    parameter GRAN_SET_W = `NB_GRAN_SET_W,
    parameter GRAN_TAG_W = `NB_GRAN_W - GRAN_SET_W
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
    input wire [      2*SQ_PTR_W-1:0] wr_bound,
    input wire [    2*GRAN_SET_W-1:0] wr_gran0,
    input wire [    2*GRAN_SET_W-1:0] wr_gran1,
    input wire [                 1:0] wr_gran1_en,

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
    output wire [    4*SQ_PTR_W-1:0] win_sq_pos,
    output wire [    4*SQ_PTR_W-1:0] win_bound,
    output wire [  4*GRAN_SET_W-1:0] win_gran0,
    output wire [  4*GRAN_SET_W-1:0] win_gran1,
    output wire [               3:0] win_gran1_en,
    output wire [  4*GRAN_TAG_W-1:0] win_tag0,
    output wire [  4*GRAN_TAG_W-1:0] win_tag1,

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

    localparam WID_W = (SQ_PTR_W > 4) ? SQ_PTR_W : 4;

    // ========================================================================
    // Internal connections
    // ========================================================================
    wire [           LQ_PTR_W-1:0] flush_tail;
    wire [         4*LQ_IDX_W-1:0] head_index;
    wire [                    1:0] wr_exec;
    wire [                    1:0] wr_park;
    wire [                    1:0] wr_woken;
    wire [            2*WID_W-1:0] wr_park_id;
    wire [                    1:0] wr_reord;
    wire [           LQ_DEPTH-1:0] wake_event;
    wire [           LQ_DEPTH-1:0] rei_hit;
    wire [           LQ_IDX_W-1:0] det_idx;

    wire [           LQ_DEPTH-1:0] entry_alloc;
    wire [           LQ_DEPTH-1:0] entry_valid;
    wire [           LQ_DEPTH-1:0] entry_parked;
    wire [           LQ_DEPTH-1:0] entry_woken;
    wire [           LQ_DEPTH-1:0] entry_done;
    wire [           LQ_DEPTH-1:0] entry_load;
    wire [           LQ_DEPTH-1:0] entry_io;
    wire [           LQ_DEPTH-1:0] entry_fault;
    wire [           LQ_DEPTH-1:0] entry_pipe;
    wire [LQ_DEPTH*`NB_WAKE_W-1:0] entry_cause;
    wire [     LQ_DEPTH*WID_W-1:0] entry_wake_id;
    wire [           LQ_DEPTH-1:0] entry_wake_data;
    wire [ LQ_DEPTH*`NB_TAG_W-1:0] entry_tag;
    wire [  LQ_DEPTH*`NB_OP_W-1:0] entry_op;
    wire [LQ_DEPTH*`NB_FUNC_W-1:0] entry_func;
    wire [LQ_DEPTH*`NB_SIZE_W-1:0] entry_size;
    wire [           LQ_DEPTH-1:0] entry_signed;
    wire [           LQ_DEPTH-1:0] entry_aq;
    wire [           LQ_DEPTH-1:0] entry_rl;
    wire [  LQ_DEPTH*`NB_PA_W-1:0] entry_pa;
    wire [LQ_DEPTH*`NB_LINE_W-1:0] entry_pa_hi;
    wire [  LQ_DEPTH*SQ_PTR_W-1:0] entry_sq_pos;
    wire [           LQ_DEPTH-1:0] entry_pred_valid;
    wire [  LQ_DEPTH*SQ_PTR_W-1:0] entry_pred_sq;

    // ========================================================================
    // Entry storage and control
    // ========================================================================
    nb_lsu_load_queue_entries #(
        .LQ_DEPTH(LQ_DEPTH),
        .SQ_DEPTH(SQ_DEPTH),
        .LQ_IDX_W(LQ_IDX_W),
        .SQ_IDX_W(SQ_IDX_W),
        .LQ_PTR_W(LQ_PTR_W),
        .SQ_PTR_W(SQ_PTR_W),
        .WID_W   (WID_W)
    ) u_entries (
        .clk             (clk),
        .rst             (rst),
        .alloc_valid     (alloc_valid),
        .alloc_idx       (alloc_idx),
        .alloc_sq_pos    (alloc_sq_pos),
        .alloc_tag       (alloc_tag),
        .alloc_op        (alloc_op),
        .alloc_func      (alloc_func),
        .alloc_size      (alloc_size),
        .alloc_signed    (alloc_signed),
        .alloc_aq        (alloc_aq),
        .alloc_rl        (alloc_rl),
        .alloc_ssit      (alloc_ssit),
        .pred_valid      (pred_valid),
        .pred_lq_idx     (pred_lq_idx),
        .pred_sq_ptr     (pred_sq_ptr),
        .head_ptr        (head_ptr),
        .commit_n        (commit_n),
        .head_tag        (head_tag),
        .flush_valid     (flush_valid),
        .flush_tag       (flush_tag),
        .flush_keep      (flush_keep),
        .flush_tail      (flush_tail),
        .head_index      (head_index),
        .wr_valid        (wr_valid),
        .wr_idx          (wr_idx),
        .wr_fault        (wr_fault),
        .wr_wake         (wr_wake),
        .wr_wake_data    (wr_wake_data),
        .wr_pa           (wr_pa),
        .wr_pa_hi        (wr_pa_hi),
        .wr_io           (wr_io),
        .wr_unres_ssit   (wr_unres_ssit),
        .wr_exec         (wr_exec),
        .wr_park         (wr_park),
        .wr_woken        (wr_woken),
        .wr_park_id      (wr_park_id),
        .wake_event      (wake_event),
        .rei_hit         (rei_hit),
        .entry_alloc     (entry_alloc),
        .entry_valid     (entry_valid),
        .entry_parked    (entry_parked),
        .entry_woken     (entry_woken),
        .entry_done      (entry_done),
        .entry_load      (entry_load),
        .entry_io        (entry_io),
        .entry_fault     (entry_fault),
        .entry_pipe      (entry_pipe),
        .entry_cause     (entry_cause),
        .entry_wake_id   (entry_wake_id),
        .entry_wake_data (entry_wake_data),
        .entry_tag       (entry_tag),
        .entry_op        (entry_op),
        .entry_func      (entry_func),
        .entry_size      (entry_size),
        .entry_signed    (entry_signed),
        .entry_aq        (entry_aq),
        .entry_rl        (entry_rl),
        .entry_pa        (entry_pa),
        .entry_pa_hi     (entry_pa_hi),
        .entry_sq_pos    (entry_sq_pos),
        .entry_pred_valid(entry_pred_valid),
        .entry_pred_sq   (entry_pred_sq),
        .det_idx         (det_idx),
        .det_tag         (det_tag),
        .det_pa          (det_pa),
        .det_pa_hi       (det_pa_hi),
        .det_size        (det_size),
        .det_signed      (det_signed),
        .det_sq_pos      (det_sq_pos),
        .det_ssit        (det_ssit),
        .det_unres_ssit  (det_unres_ssit),
        .hop_done        (hop_done),
        .cnt_wait_st     (cnt_wait_st),
        .cnt_pred        (cnt_pred),
        .cnt_l1_retry    (cnt_l1_retry),
        .cnt_l1_miss     (cnt_l1_miss),
        .cnt_tlb_miss    (cnt_tlb_miss)
    );

    // ========================================================================
    // Wake events, re-issue and L0 entry read
    // ========================================================================
    nb_lsu_load_queue_issue #(
        .LQ_DEPTH(LQ_DEPTH),
        .SQ_DEPTH(SQ_DEPTH),
        .LQ_IDX_W(LQ_IDX_W),
        .SQ_IDX_W(SQ_IDX_W),
        .LQ_PTR_W(LQ_PTR_W),
        .SQ_PTR_W(SQ_PTR_W),
        .WID_W   (WID_W)
    ) u_issue (
        .clk             (clk),
        .rst             (rst),
        .head_ptr        (head_ptr),
        .sq_head_ptr     (sq_head_ptr),
        .head_tag        (head_tag),
        .flush_valid     (flush_valid),
        .flush_tag       (flush_tag),
        .pred_valid      (pred_valid),
        .pred_lq_idx     (pred_lq_idx),
        .pred_sq_ptr     (pred_sq_ptr),
        .l0_idx          (l0_idx),
        .l0_size         (l0_size),
        .l0_signed       (l0_signed),
        .l0_op           (l0_op),
        .l0_sq_pos       (l0_sq_pos),
        .l0_pred_valid   (l0_pred_valid),
        .l0_pred_sq      (l0_pred_sq),
        .rei_valid       (rei_valid),
        .rei_idx         (rei_idx),
        .rei_tag         (rei_tag),
        .rei_va          (rei_va),
        .rei_size        (rei_size),
        .rei_signed      (rei_signed),
        .rei_op          (rei_op),
        .rei_sq_pos      (rei_sq_pos),
        .rei_accept      (rei_accept),
        .wr_valid        (wr_valid),
        .wr_idx          (wr_idx),
        .wr_done         (wr_done),
        .wr_fault        (wr_fault),
        .wr_wake         (wr_wake),
        .wr_wake_id      (wr_wake_id),
        .wr_wake_data    (wr_wake_data),
        .wr_wake_now     (wr_wake_now),
        .wr_va           (wr_va),
        .ev_fill_valid   (ev_fill_valid),
        .ev_fill_mshr    (ev_fill_mshr),
        .walk_done       (walk_done),
        .sq_res_valid    (sq_res_valid),
        .sq_res_ptr      (sq_res_ptr),
        .sq_data_valid   (sq_data_valid),
        .sq_data_idx     (sq_data_idx),
        .entry_parked    (entry_parked),
        .entry_woken     (entry_woken),
        .entry_pipe      (entry_pipe),
        .entry_cause     (entry_cause),
        .entry_wake_id   (entry_wake_id),
        .entry_wake_data (entry_wake_data),
        .entry_tag       (entry_tag),
        .entry_op        (entry_op),
        .entry_size      (entry_size),
        .entry_signed    (entry_signed),
        .entry_sq_pos    (entry_sq_pos),
        .entry_pred_valid(entry_pred_valid),
        .entry_pred_sq   (entry_pred_sq),
        .wr_exec         (wr_exec),
        .wr_park         (wr_park),
        .wr_woken        (wr_woken),
        .wr_park_id      (wr_park_id),
        .wake_event      (wake_event),
        .rei_hit         (rei_hit)
    );

    // ========================================================================
    // Ordering pointer
    // ========================================================================
    nb_lsu_load_queue_order #(
        .LQ_DEPTH(LQ_DEPTH),
        .LQ_IDX_W(LQ_IDX_W),
        .LQ_PTR_W(LQ_PTR_W)
    ) u_order (
        .clk        (clk),
        .rst        (rst),
        .head_ptr   (head_ptr),
        .tail_ptr   (tail_ptr),
        .flush_valid(flush_valid),
        .keep_count (flush_keep),
        .new_tail   (flush_tail),
        .entry_done (entry_done),
        .wr_exec    (wr_exec),
        .wr_idx     (wr_idx),
        .hop_done   (hop_done),
        .head_at    (head_index[LQ_IDX_W-1:0]),
        .wr_reord   (wr_reord)
    );

    // ========================================================================
    // Filter state and check window
    // ========================================================================
    nb_lsu_load_queue_window #(
        .LQ_DEPTH  (LQ_DEPTH),
        .EPOCH_W   (EPOCH_W),
        .LQ_IDX_W  (LQ_IDX_W),
        .LQ_PTR_W  (LQ_PTR_W),
        .SQ_PTR_W  (SQ_PTR_W),
        .GRAN_SET_W(GRAN_SET_W),
        .GRAN_TAG_W(GRAN_TAG_W)
    ) u_window (
        .clk         (clk),
        .rst         (rst),
        .tail_ptr    (tail_ptr),
        .chk_ptr     (chk_ptr),
        .wr_valid    (wr_valid),
        .wr_idx      (wr_idx),
        .wr_split    (wr_split),
        .wr_unres    (wr_unres),
        .wr_reord    (wr_reord),
        .wr_snoop0   (wr_snoop0),
        .wr_snoop1   (wr_snoop1),
        .wr_bucket0  (wr_bucket0),
        .wr_bucket1  (wr_bucket1),
        .wr_fill     (wr_fill),
        .wr_rpl      (wr_rpl),
        .wr_wrapped  (wr_wrapped),
        .wr_bound    (wr_bound),
        .wr_gran0    (wr_gran0),
        .wr_gran1    (wr_gran1),
        .wr_gran1_en (wr_gran1_en),
        .any_wrap    (any_wrap),
        .alloc_hit   (entry_alloc),
        .entry_done  (entry_done),
        .entry_load  (entry_load),
        .entry_io    (entry_io),
        .entry_fault (entry_fault),
        .entry_sq_pos(entry_sq_pos),
        .entry_pa    (entry_pa),
        .entry_pa_hi (entry_pa_hi),
        .win_valid   (win_valid),
        .win_done    (win_done),
        .win_nocheck (win_nocheck),
        .win_reord   (win_reord),
        .win_unres   (win_unres),
        .win_wrapped (win_wrapped),
        .win_split   (win_split),
        .win_snoop0  (win_snoop0),
        .win_snoop1  (win_snoop1),
        .win_bucket0 (win_bucket0),
        .win_bucket1 (win_bucket1),
        .win_fill    (win_fill),
        .win_rpl     (win_rpl),
        .win_sq_pos  (win_sq_pos),
        .win_bound   (win_bound),
        .win_gran0   (win_gran0),
        .win_gran1   (win_gran1),
        .win_gran1_en(win_gran1_en),
        .win_tag0    (win_tag0),
        .win_tag1    (win_tag1),
        .det_idx     (det_idx)
    );

    // ========================================================================
    // Premature values
    // ========================================================================
    nb_lsu_load_queue_values #(
        .LQ_DEPTH(LQ_DEPTH),
        .LQ_IDX_W(LQ_IDX_W)
    ) u_values (
        .clk        (clk),
        .rst        (rst),
        .wr_valid   (wr_valid),
        .wr_idx     (wr_idx),
        .wr_done    (wr_done),
        .wr_fault   (wr_fault),
        .wr_value   (wr_value),
        .val_rd_en  (val_rd_en),
        .val_rd_idx (val_rd_idx),
        .val_rd_data(val_rd_data)
    );

    // ========================================================================
    // Head entries and commit counts
    // ========================================================================
    nb_lsu_load_queue_head #(
        .LQ_DEPTH(LQ_DEPTH),
        .LQ_IDX_W(LQ_IDX_W),
        .LQ_PTR_W(LQ_PTR_W)
    ) u_head (
        .head_ptr     (head_ptr),
        .head_index   (head_index),
        .chk_ptr      (chk_ptr),
        .commit_n     (commit_n),
        .head_tags    (head_tags),
        .head_valid   (head_valid),
        .ready_n      (ready_n),
        .entry_valid  (entry_valid),
        .entry_parked (entry_parked),
        .entry_done   (entry_done),
        .entry_cause  (entry_cause),
        .entry_tag    (entry_tag),
        .entry_op     (entry_op),
        .entry_func   (entry_func),
        .entry_size   (entry_size),
        .entry_signed (entry_signed),
        .entry_aq     (entry_aq),
        .entry_rl     (entry_rl),
        .entry_pa     (entry_pa),
        .entry_io     (entry_io),
        .entry_fault  (entry_fault),
        .hd_valid     (hd_valid),
        .hd_tag       (hd_tag),
        .hd_op        (hd_op),
        .hd_func      (hd_func),
        .hd_size      (hd_size),
        .hd_signed    (hd_signed),
        .hd_aq        (hd_aq),
        .hd_rl        (hd_rl),
        .hd_pa        (hd_pa),
        .hd_io        (hd_io),
        .hd_wait      (hd_wait),
        .hd_fault     (hd_fault),
        .cnt_ld_commit(cnt_ld_commit)
    );

endmodule
