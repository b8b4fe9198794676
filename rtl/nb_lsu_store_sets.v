// ============================================================================
// nb_lsu_store_sets.v : store-set dependence predictor
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_store_sets #(
    parameter LQ_DEPTH     = 96,
    parameter SQ_DEPTH     = 64,
    parameter SSIT_ENTRIES = 2048,
    parameter LFST_ENTRIES = 64,
    parameter LQ_IDX_W     = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W     = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W     = SQ_IDX_W + 1
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          enable,
    input  wire [31:0]                   clear_period,

    // allocation group
    input  wire [3:0]                    alloc_ld,
    input  wire [3:0]                    alloc_st,
    input  wire [4*`NB_XLEN-1:0]         alloc_pc,
    input  wire [4*LQ_IDX_W-1:0]         alloc_lq_idx,
    input  wire [4*SQ_PTR_W-1:0]         alloc_sq_ptr,
    output wire [4*`NB_SSIT_IDX_W-1:0]   alloc_ssit,

    // prediction, one cycle after allocation
    output wire [3:0]                    pred_valid,
    output wire [4*LQ_IDX_W-1:0]         pred_lq_idx,
    output wire [4*SQ_PTR_W-1:0]         pred_sq_ptr,

    // store resolve, flush and training
    input  wire                          res_valid,
    input  wire [SQ_PTR_W-1:0]           res_ptr,
    input  wire                          flush_valid,
    input  wire                          train_valid,
    input  wire [`NB_SSIT_IDX_W-1:0]     train_load_ssit,
    input  wire [`NB_SSIT_IDX_W-1:0]     train_store_ssit,

    output wire                          cnt_conflict
);

endmodule
