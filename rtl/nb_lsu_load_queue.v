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
    input  wire                          clk,
    input  wire                          rst,

    // allocation
    input  wire [3:0]                    alloc_valid,
    input  wire [4*LQ_IDX_W-1:0]         alloc_idx,
    input  wire [4*SQ_PTR_W-1:0]         alloc_sq_pos,
    input  wire [4*`NB_TAG_W-1:0]        alloc_tag,
    input  wire [4*`NB_OP_W-1:0]         alloc_op,
    input  wire [4*`NB_FUNC_W-1:0]       alloc_func,
    input  wire [4*`NB_SIZE_W-1:0]       alloc_size,
    input  wire [3:0]                    alloc_signed,
    input  wire [3:0]                    alloc_aq,
    input  wire [3:0]                    alloc_rl,
    input  wire [4*`NB_SSIT_IDX_W-1:0]   alloc_ssit,

    // store-set prediction, one cycle after allocation
    input  wire [3:0]                    pred_valid,
    input  wire [4*LQ_IDX_W-1:0]         pred_lq_idx,
    input  wire [4*SQ_PTR_W-1:0]         pred_sq_ptr,

    // pointers, commit and flush
    input  wire [LQ_PTR_W-1:0]           head_ptr,
    input  wire [LQ_PTR_W-1:0]           tail_ptr,
    input  wire [2:0]                    commit_n,
    input  wire [SQ_PTR_W-1:0]           sq_head_ptr,
    input  wire [`NB_TAG_W-1:0]          head_tag,
    input  wire                          flush_valid,
    input  wire [`NB_TAG_W-1:0]          flush_tag,
    output wire [LQ_IDX_W:0]             flush_keep,
    output wire [4*`NB_TAG_W-1:0]        head_tags,
    output wire [3:0]                    head_valid,
    input  wire [LQ_PTR_W-1:0]           chk_ptr,
    output wire [2:0]                    ready_n,

    // L0 entry read, per pipe
    input  wire [2*LQ_IDX_W-1:0]         l0_idx,
    output wire [2*`NB_SIZE_W-1:0]       l0_size,
    output wire [1:0]                    l0_signed,
    output wire [2*`NB_OP_W-1:0]         l0_op,
    output wire [2*SQ_PTR_W-1:0]         l0_sq_pos,
    output wire [1:0]                    l0_pred_valid,
    output wire [2*SQ_PTR_W-1:0]         l0_pred_sq,

    // re-issue, per pipe
    output wire [1:0]                    rei_valid,
    output wire [2*LQ_IDX_W-1:0]         rei_idx,
    output wire [2*`NB_TAG_W-1:0]        rei_tag,
    output wire [2*`NB_VA_W-1:0]         rei_va,
    output wire [2*`NB_SIZE_W-1:0]       rei_size,
    output wire [1:0]                    rei_signed,
    output wire [2*`NB_OP_W-1:0]         rei_op,
    output wire [2*SQ_PTR_W-1:0]         rei_sq_pos,
    input  wire [1:0]                    rei_accept,

    // L3 entry write, per pipe
    input  wire [1:0]                    wr_valid,
    input  wire [2*LQ_IDX_W-1:0]         wr_idx,
    input  wire [1:0]                    wr_done,
    input  wire [1:0]                    wr_fault,
    input  wire [2*`NB_WAKE_W-1:0]       wr_wake,
    input  wire [2*SQ_PTR_W-1:0]         wr_wake_id,
    input  wire [1:0]                    wr_wake_data,
    input  wire [1:0]                    wr_wake_now,
    input  wire [2*`NB_VA_W-1:0]         wr_va,
    input  wire [2*`NB_PA_W-1:0]         wr_pa,
    input  wire [2*`NB_LINE_W-1:0]       wr_pa_hi,
    input  wire [1:0]                    wr_split,
    input  wire [1:0]                    wr_io,
    input  wire [2*`NB_XLEN-1:0]         wr_value,
    input  wire [1:0]                    wr_unres,
    input  wire [2*`NB_SSIT_IDX_W-1:0]   wr_unres_ssit,
    input  wire [2*EPOCH_W-1:0]          wr_snoop0,
    input  wire [2*EPOCH_W-1:0]          wr_snoop1,
    input  wire [2*`NB_BUCKET_W-1:0]     wr_bucket0,
    input  wire [2*`NB_BUCKET_W-1:0]     wr_bucket1,
    input  wire [2*EPOCH_W-1:0]          wr_fill,
    input  wire [2*EPOCH_W-1:0]          wr_rpl,
    input  wire [1:0]                    wr_wrapped,

    // wake events
    input  wire                          ev_fill_valid,
    input  wire [`NB_MSHR_W-1:0]         ev_fill_mshr,
    input  wire                          walk_done,
    input  wire                          sq_res_valid,
    input  wire [SQ_PTR_W-1:0]           sq_res_ptr,
    input  wire                          sq_data_valid,
    input  wire [SQ_IDX_W-1:0]           sq_data_idx,
    input  wire                          any_wrap,

    // check window at chk_ptr
    output wire [3:0]                    win_valid,
    output wire [3:0]                    win_done,
    output wire [3:0]                    win_nocheck,
    output wire [3:0]                    win_reord,
    output wire [3:0]                    win_unres,
    output wire [3:0]                    win_wrapped,
    output wire [3:0]                    win_split,
    output wire [4*EPOCH_W-1:0]          win_snoop0,
    output wire [4*EPOCH_W-1:0]          win_snoop1,
    output wire [4*`NB_BUCKET_W-1:0]     win_bucket0,
    output wire [4*`NB_BUCKET_W-1:0]     win_bucket1,
    output wire [4*EPOCH_W-1:0]          win_fill,
    output wire [4*EPOCH_W-1:0]          win_rpl,

    // detail of the entry at chk_ptr
    output wire [`NB_TAG_W-1:0]          det_tag,
    output wire [`NB_PA_W-1:0]           det_pa,
    output wire [`NB_LINE_W-1:0]         det_pa_hi,
    output wire [`NB_SIZE_W-1:0]         det_size,
    output wire                          det_signed,
    output wire [SQ_PTR_W-1:0]           det_sq_pos,
    output wire [`NB_SSIT_IDX_W-1:0]     det_ssit,
    output wire [`NB_SSIT_IDX_W-1:0]     det_unres_ssit,

    // premature value read, data one cycle later
    input  wire                          val_rd_en,
    input  wire [LQ_IDX_W-1:0]           val_rd_idx,
    output wire [`NB_XLEN-1:0]           val_rd_data,

    // head entry for the store buffer's head-op engine
    output wire                          hd_valid,
    output wire [`NB_TAG_W-1:0]          hd_tag,
    output wire [`NB_OP_W-1:0]           hd_op,
    output wire [`NB_FUNC_W-1:0]         hd_func,
    output wire [`NB_SIZE_W-1:0]         hd_size,
    output wire                          hd_signed,
    output wire                          hd_aq,
    output wire                          hd_rl,
    output wire [`NB_PA_W-1:0]           hd_pa,
    output wire                          hd_io,
    output wire                          hd_wait,
    output wire                          hd_fault,
    input  wire                          hop_done,

    // counters: loads committed, and cycles with a load parked on each cause
    output wire [2:0]                    cnt_ld_commit,
    output wire                          cnt_wait_st,
    output wire                          cnt_pred,
    output wire                          cnt_l1_retry,
    output wire                          cnt_l1_miss,
    output wire                          cnt_tlb_miss
);

endmodule
