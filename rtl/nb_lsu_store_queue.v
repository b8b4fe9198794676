// ============================================================================
// nb_lsu_store_queue.v : store queue, store-address pipe and search
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_store_queue #(
    parameter SQ_DEPTH = 64,
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input  wire                          clk,
    input  wire                          rst,

    // store-address issue port
    input  wire                          s_sta_valid,
    output wire                          s_sta_ready,
    input  wire [`NB_TAG_W-1:0]          s_sta_tag,
    input  wire [SQ_IDX_W-1:0]           s_sta_sq_idx,
    input  wire [`NB_XLEN-1:0]           s_sta_base,
    input  wire [`NB_XLEN-1:0]           s_sta_offset,

    // store-data port
    input  wire                          s_std_valid,
    output wire                          s_std_ready,
    input  wire [SQ_IDX_W-1:0]           s_std_sq_idx,
    input  wire [`NB_XLEN-1:0]           s_std_data,

    // DTLB port
    output wire                          m_tlb_req_valid,
    output wire [`NB_VA_W-1:0]           m_tlb_req_vaddr,
    output wire                          m_tlb_req_store,
    input  wire                          m_tlb_resp_hit,
    input  wire [`NB_PA_W-1:0]           m_tlb_resp_paddr,
    input  wire [`NB_TLB_FAULT_W-1:0]    m_tlb_resp_fault,
    input  wire                          m_tlb_resp_io,
    input  wire                          walk_done,

    // allocation
    input  wire [3:0]                    alloc_valid,
    input  wire [4*SQ_PTR_W-1:0]         alloc_ptr,
    input  wire [4*`NB_TAG_W-1:0]        alloc_tag,
    input  wire [4*`NB_OP_W-1:0]         alloc_op,
    input  wire [4*`NB_SIZE_W-1:0]       alloc_size,
    input  wire [4*`NB_SSIT_IDX_W-1:0]   alloc_ssit,

    // pointers, commit and flush
    input  wire [SQ_PTR_W-1:0]           head_ptr,
    input  wire [SQ_PTR_W-1:0]           cmt_ptr,
    input  wire [SQ_PTR_W-1:0]           tail_ptr,
    input  wire [2:0]                    commit_n,
    input  wire [`NB_TAG_W-1:0]          head_tag,
    input  wire                          flush_valid,
    input  wire [`NB_TAG_W-1:0]          flush_tag,
    output wire [SQ_IDX_W:0]             flush_keep,
    output wire [4*`NB_TAG_W-1:0]        cmt_tags,
    output wire [3:0]                    cmt_valid,
    output wire [2:0]                    ready_n,

    // load searches: request in L2, result in L3
    input  wire [1:0]                    srch_valid,
    input  wire [2*`NB_LINE_W-1:0]       srch_line,
    input  wire [2*`NB_LINE_BYTES-1:0]   srch_mask,
    input  wire [2*`NB_LINE_OFF_W-1:0]   srch_off,
    input  wire [2*SQ_PTR_W-1:0]         srch_sq_pos,
    output wire [1:0]                    srch_fwd,
    output wire [2*`NB_XLEN-1:0]         srch_data,
    output wire [1:0]                    srch_wait,
    output wire [2*SQ_PTR_W-1:0]         srch_wait_ptr,
    output wire [1:0]                    srch_wait_data,
    output wire [1:0]                    srch_unres,
    output wire [2*`NB_SSIT_IDX_W-1:0]   srch_unres_ssit,

    // predicted-store check, level, per pipe
    input  wire [2*SQ_PTR_W-1:0]         pred_ptr,
    output wire [1:0]                    pred_pending,

    // events
    output wire                          res_valid,
    output wire [SQ_PTR_W-1:0]           res_ptr,
    output wire                          data_valid,
    output wire [SQ_IDX_W-1:0]           data_idx,
    output wire                          fault_valid,
    output wire [`NB_TAG_W-1:0]          fault_tag,
    output wire [`NB_CAUSE_W-1:0]        fault_cause,
    output wire [`NB_VA_W-1:0]           fault_vaddr,

    // drain into the store buffer
    output wire                          drn_valid,
    input  wire                          drn_ready,
    output wire [`NB_LINE_W-1:0]         drn_line,
    output wire [`NB_LINE_OFF_W-1:0]     drn_off,
    output wire [`NB_LINE_BYTES-1:0]     drn_mask,
    output wire [`NB_XLEN-1:0]           drn_data,
    output wire [`NB_DRN_W-1:0]          drn_kind,
    output wire                          drain,

    // entry at the commit pointer, for head ops
    output wire                          cm_valid,
    output wire [`NB_OP_W-1:0]           cm_op,
    output wire [`NB_PA_W-1:0]           cm_pa,
    output wire [`NB_SIZE_W-1:0]         cm_size,
    output wire [`NB_XLEN-1:0]           cm_data,
    output wire                          cm_resolved,
    output wire                          cm_data_ok,
    output wire                          cm_fault,
    output wire                          cm_io
);

endmodule
