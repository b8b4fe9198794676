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
    input  wire                         clk,
    input  wire                         rst,

    // allocate port
    input  wire [3:0]                   s_alloc_valid,
    input  wire [4*`NB_OP_W-1:0]        s_alloc_op,
    output wire [4*LQ_IDX_W-1:0]        s_alloc_lq_idx,
    output wire [4*SQ_IDX_W-1:0]        s_alloc_sq_idx,
    output wire [2:0]                   s_alloc_lq_free,
    output wire [2:0]                   s_alloc_sq_free,

    // allocation writes
    output wire [3:0]                   lq_alloc_valid,
    output wire [4*LQ_IDX_W-1:0]        lq_alloc_idx,
    output wire [4*SQ_PTR_W-1:0]        lq_alloc_sq_pos,
    output wire [3:0]                   sq_alloc_valid,
    output wire [4*SQ_PTR_W-1:0]        sq_alloc_ptr,

    // commit port
    input  wire [3:0]                   s_commit_valid,
    input  wire [4*`NB_TAG_W-1:0]       s_commit_tag,
    input  wire [4*`NB_TAG_W-1:0]       lq_head_tags,
    input  wire [3:0]                   lq_head_valid,
    input  wire [4*`NB_TAG_W-1:0]       sq_cmt_tags,
    input  wire [3:0]                   sq_cmt_valid,
    output wire [2:0]                   lq_commit_n,
    output wire [2:0]                   sq_commit_n,

    // flush
    input  wire                         flush_valid,
    input  wire [LQ_IDX_W:0]            lq_flush_keep,
    input  wire [SQ_IDX_W:0]            sq_flush_keep,

    // pointers
    input  wire                         sq_drain,
    output wire [LQ_PTR_W-1:0]          lq_head_ptr,
    output wire [LQ_PTR_W-1:0]          lq_tail_ptr,
    output wire [SQ_PTR_W-1:0]          sq_head_ptr,
    output wire [SQ_PTR_W-1:0]          sq_cmt_ptr,
    output wire [SQ_PTR_W-1:0]          sq_tail_ptr,

    // commit-ready port
    input  wire [2:0]                   lq_ready_n,
    input  wire [2:0]                   sq_ready_n,
    output wire [2:0]                   m_cready_lq,
    output wire [2:0]                   m_cready_sq,

    // faults from the three AGUs: load pipe 0, load pipe 1, store
    input  wire [`NB_TAG_W-1:0]         head_tag,
    input  wire [`NB_TAG_W-1:0]         flush_tag,
    input  wire [2:0]                   fault_valid,
    input  wire [3*`NB_TAG_W-1:0]       fault_tag,
    input  wire [3*`NB_CAUSE_W-1:0]     fault_cause,
    input  wire [3*`NB_VA_W-1:0]        fault_vaddr,
    output wire                         m_fault_valid,
    output wire [`NB_TAG_W-1:0]         m_fault_tag,
    output wire [`NB_CAUSE_W-1:0]       m_fault_cause,
    output wire [`NB_VA_W-1:0]          m_fault_vaddr,

    // mode change and status
    input  wire                         mode_hold,
    output wire                         lq_empty,
    output wire                         sq_empty,
    output wire                         cnt_lq_full,
    output wire                         cnt_sq_full
);

endmodule
