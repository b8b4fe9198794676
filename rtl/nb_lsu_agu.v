// ============================================================================
// nb_lsu_agu.v : address add, checks, line split and fault cause
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_agu (
    // address stage
    input  wire [`NB_XLEN-1:0]           base,
    input  wire [`NB_XLEN-1:0]           offset,
    input  wire [`NB_SIZE_W-1:0]         size,
    input  wire                          atomic,
    input  wire                          store,
    output wire [`NB_VA_W-1:0]           va,
    output wire [`NB_VA_W-1:0]           va_hi,
    output wire                          line_cross,
    output wire [`NB_LINE_BYTES-1:0]     mask_lo,
    output wire [`NB_LINE_BYTES-1:0]     mask_hi,
    output wire                          misaligned,
    output wire                          noncanon,

    // translation stage
    input  wire                          xl_store,
    input  wire                          xl_misaligned,
    input  wire                          xl_noncanon,
    input  wire                          tlb_hit,
    input  wire [`NB_TLB_FAULT_W-1:0]    tlb_fault,
    output wire                          xl_fault,
    output wire [`NB_CAUSE_W-1:0]        xl_cause
);

endmodule
