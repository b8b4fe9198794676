// ============================================================================
// nb_lsu_replay.v : epochs, in-order check, replay, compare and squash
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_replay #(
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

    // configuration
    input  wire [`NB_FILTER_W-1:0]       filter,

    // L1D event port
    input  wire                          s_ev_inv_valid,
    input  wire [`NB_LINE_W-1:0]         s_ev_inv_line,
    input  wire                          s_ev_fill_valid,
    input  wire [`NB_MSHR_W-1:0]         s_ev_fill_mshr,

    // epochs
    output wire [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs,
    output wire [EPOCH_W-1:0]            fill_epoch,
    output wire [EPOCH_W-1:0]            rpl_epoch,
    output wire [`NB_BUCKETS-1:0]        snoop_wrap,
    output wire                          fill_wrap,
    output wire                          rpl_wrap,
    output wire                          any_wrap,

    // pointers and flush
    input  wire [LQ_PTR_W-1:0]           lq_head_ptr,
    input  wire [LQ_PTR_W-1:0]           lq_tail_ptr,
    input  wire [SQ_PTR_W-1:0]           sq_head_ptr,
    input  wire [`NB_TAG_W-1:0]          head_tag,
    input  wire                          flush_valid,
    input  wire [`NB_TAG_W-1:0]          flush_tag,
    output wire [LQ_PTR_W-1:0]           chk_ptr,

    // check window at chk_ptr
    input  wire [3:0]                    win_valid,
    input  wire [3:0]                    win_done,
    input  wire [3:0]                    win_nocheck,
    input  wire [3:0]                    win_reord,
    input  wire [3:0]                    win_unres,
    input  wire [3:0]                    win_wrapped,
    input  wire [3:0]                    win_split,
    input  wire [4*EPOCH_W-1:0]          win_snoop0,
    input  wire [4*EPOCH_W-1:0]          win_snoop1,
    input  wire [4*`NB_BUCKET_W-1:0]     win_bucket0,
    input  wire [4*`NB_BUCKET_W-1:0]     win_bucket1,
    input  wire [4*EPOCH_W-1:0]          win_fill,
    input  wire [4*EPOCH_W-1:0]          win_rpl,

    // detail of the entry at chk_ptr
    input  wire [`NB_TAG_W-1:0]          det_tag,
    input  wire [`NB_PA_W-1:0]           det_pa,
    input  wire [`NB_LINE_W-1:0]         det_pa_hi,
    input  wire [`NB_SIZE_W-1:0]         det_size,
    input  wire                          det_signed,
    input  wire [SQ_PTR_W-1:0]           det_sq_pos,
    input  wire [`NB_SSIT_IDX_W-1:0]     det_ssit,
    input  wire [`NB_SSIT_IDX_W-1:0]     det_unres_ssit,

    // premature value read
    output wire                          val_rd_en,
    output wire [LQ_IDX_W-1:0]           val_rd_idx,
    input  wire [`NB_XLEN-1:0]           val_rd_data,

    // store buffer merge, sampled in the request cycle, data one cycle later
    output wire                          sbr_valid,
    output wire [`NB_LINE_W-1:0]         sbr_line,
    output wire [2:0]                    sbr_dw,
    input  wire [8*`NB_WIN_BYTES-1:0]    sbr_data,
    input  wire [`NB_WIN_BYTES-1:0]      sbr_mask,

    // L1D replay read port
    output wire                          m_rp_req_valid,
    output wire [`NB_PA_W-1:0]           m_rp_req_addr,
    output wire [`NB_RKIND_W-1:0]        m_rp_req_kind,
    output wire                          m_rp_req_mshr_valid,
    output wire [`NB_MSHR_W-1:0]         m_rp_req_mshr,
    input  wire                          m_rp_resp_valid,
    input  wire [`NB_RESP_W-1:0]         m_rp_resp_code,
    input  wire [`NB_MSHR_W-1:0]         m_rp_resp_mshr,
    input  wire [8*`NB_WIN_BYTES-1:0]    m_rp_resp_data,

    // head-op reads from the store buffer
    input  wire                          hop_rd_valid,
    output wire                          hop_rd_ready,
    input  wire [`NB_PA_W-1:0]           hop_rd_addr,
    input  wire [`NB_RKIND_W-1:0]        hop_rd_kind,
    input  wire                          hop_rd_mshr_valid,
    input  wire [`NB_MSHR_W-1:0]         hop_rd_mshr,
    output wire                          hop_resp_valid,
    output wire [`NB_RESP_W-1:0]         hop_resp_code,
    output wire [`NB_MSHR_W-1:0]         hop_resp_mshr,
    output wire [8*`NB_WIN_BYTES-1:0]    hop_resp_data,

    // late result and squash
    input  wire                          hop_late_valid,
    input  wire [`NB_TAG_W-1:0]          hop_late_tag,
    input  wire [`NB_XLEN-1:0]           hop_late_data,
    output wire                          m_late_valid,
    output wire [`NB_TAG_W-1:0]          m_late_tag,
    output wire [`NB_XLEN-1:0]           m_late_data,
    output wire                          m_squash_valid,
    output wire [`NB_TAG_W-1:0]          m_squash_tag,

    // predictor training
    output wire                          train_valid,
    output wire [`NB_SSIT_IDX_W-1:0]     train_load_ssit,
    output wire [`NB_SSIT_IDX_W-1:0]     train_store_ssit,

    // counters
    output wire                          cnt_replay,
    output wire                          cnt_squash_unres,
    output wire                          cnt_squash_epoch,
    output wire                          cnt_squash_both,
    output wire                          cnt_squash_other
);

endmodule
