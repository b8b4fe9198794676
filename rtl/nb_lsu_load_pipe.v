// ============================================================================
// nb_lsu_load_pipe.v : four-stage load pipe
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_pipe #(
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

    // load issue port
    input  wire                          s_ld_valid,
    output wire                          s_ld_ready,
    input  wire [`NB_TAG_W-1:0]          s_ld_tag,
    input  wire [LQ_IDX_W-1:0]           s_ld_lq_idx,
    input  wire [`NB_XLEN-1:0]           s_ld_base,
    input  wire [`NB_XLEN-1:0]           s_ld_offset,

    // load result port
    output wire                          m_ld_wake_valid,
    output wire [`NB_TAG_W-1:0]          m_ld_wake_tag,
    output wire                          m_ld_wb_valid,
    output wire [`NB_TAG_W-1:0]          m_ld_wb_tag,
    output wire [`NB_XLEN-1:0]           m_ld_wb_data,
    output wire                          m_ld_wb_fault,
    output wire                          m_ld_cancel,

    // DTLB port
    output wire                          m_tlb_req_valid,
    output wire [`NB_VA_W-1:0]           m_tlb_req_vaddr,
    output wire                          m_tlb_req_store,
    input  wire                          m_tlb_resp_hit,
    input  wire [`NB_PA_W-1:0]           m_tlb_resp_paddr,
    input  wire [`NB_TLB_FAULT_W-1:0]    m_tlb_resp_fault,
    input  wire                          m_tlb_resp_io,

    // L1D load read port
    output wire                          m_l1_req_valid,
    output wire [`NB_PAGE_OFF_W-1:0]     m_l1_req_offset,
    output wire [`NB_SIZE_W-1:0]         m_l1_req_size,
    output wire [`NB_PA_W-`NB_PAGE_OFF_W-1:0] m_l1_tag_ppn,
    output wire                          m_l1_tag_kill,
    input  wire                          m_l1_resp_valid,
    input  wire [`NB_RESP_W-1:0]         m_l1_resp_code,
    input  wire [`NB_MSHR_W-1:0]         m_l1_resp_mshr,
    input  wire [8*`NB_WIN_BYTES-1:0]    m_l1_resp_data,

    // flush and head
    input  wire                          flush_valid,
    input  wire [`NB_TAG_W-1:0]          flush_tag,
    input  wire [`NB_TAG_W-1:0]          head_tag,

    // L0 entry read
    output wire [LQ_IDX_W-1:0]           l0_idx,
    input  wire [`NB_SIZE_W-1:0]         l0_size,
    input  wire                          l0_signed,
    input  wire [`NB_OP_W-1:0]           l0_op,
    input  wire [SQ_PTR_W-1:0]           l0_sq_pos,
    input  wire                          l0_pred_valid,
    input  wire [SQ_PTR_W-1:0]           l0_pred_sq,

    // re-issue from the load queue
    input  wire                          rei_valid,
    input  wire [LQ_IDX_W-1:0]           rei_idx,
    input  wire [`NB_TAG_W-1:0]          rei_tag,
    input  wire [`NB_VA_W-1:0]           rei_va,
    input  wire [`NB_SIZE_W-1:0]         rei_size,
    input  wire                          rei_signed,
    input  wire [`NB_OP_W-1:0]           rei_op,
    input  wire [SQ_PTR_W-1:0]           rei_sq_pos,
    output wire                          rei_accept,

    // store queue search
    output wire                          srch_valid,
    output wire [`NB_LINE_W-1:0]         srch_line,
    output wire [`NB_LINE_BYTES-1:0]     srch_mask,
    output wire [`NB_LINE_OFF_W-1:0]     srch_off,
    output wire [SQ_PTR_W-1:0]           srch_sq_pos,
    input  wire                          srch_fwd,
    input  wire [`NB_XLEN-1:0]           srch_data,
    input  wire                          srch_wait,
    input  wire [SQ_PTR_W-1:0]           srch_wait_ptr,
    input  wire                          srch_wait_data,
    input  wire                          srch_unres,
    input  wire [`NB_SSIT_IDX_W-1:0]     srch_unres_ssit,
    output wire [SQ_PTR_W-1:0]           pred_ptr,
    input  wire                          pred_pending,

    // store buffer search
    output wire                          sbs_valid,
    output wire [`NB_LINE_W-1:0]         sbs_line,
    output wire [2:0]                    sbs_dw,
    input  wire [8*`NB_WIN_BYTES-1:0]    sbs_data,
    input  wire [`NB_WIN_BYTES-1:0]      sbs_mask,

    // epochs
    input  wire [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs,
    input  wire [EPOCH_W-1:0]            fill_epoch,
    input  wire [EPOCH_W-1:0]            rpl_epoch,
    input  wire [`NB_BUCKETS-1:0]        snoop_wrap,
    input  wire                          fill_wrap,
    input  wire                          rpl_wrap,

    // L3 entry write
    output wire                          wr_valid,
    output wire [LQ_IDX_W-1:0]           wr_idx,
    output wire                          wr_done,
    output wire                          wr_fault,
    output wire [`NB_WAKE_W-1:0]         wr_wake,
    output wire [SQ_PTR_W-1:0]           wr_wake_id,
    output wire                          wr_wake_data,
    output wire                          wr_wake_now,
    output wire [`NB_VA_W-1:0]           wr_va,
    output wire [`NB_PA_W-1:0]           wr_pa,
    output wire [`NB_LINE_W-1:0]         wr_pa_hi,
    output wire                          wr_split,
    output wire                          wr_io,
    output wire [`NB_XLEN-1:0]           wr_value,
    output wire                          wr_unres,
    output wire [`NB_SSIT_IDX_W-1:0]     wr_unres_ssit,
    output wire [EPOCH_W-1:0]            wr_snoop0,
    output wire [EPOCH_W-1:0]            wr_snoop1,
    output wire [`NB_BUCKET_W-1:0]       wr_bucket0,
    output wire [`NB_BUCKET_W-1:0]       wr_bucket1,
    output wire [EPOCH_W-1:0]            wr_fill,
    output wire [EPOCH_W-1:0]            wr_rpl,
    output wire                          wr_wrapped,

    // fault report and counters
    output wire                          fault_valid,
    output wire [`NB_TAG_W-1:0]          fault_tag,
    output wire [`NB_CAUSE_W-1:0]        fault_cause,
    output wire [`NB_VA_W-1:0]           fault_vaddr,
    output wire                          cnt_fwd_sq,
    output wire                          cnt_fwd_sb
);

endmodule
