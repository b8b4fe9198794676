// ============================================================================
// nb_lsu_agu.v : address add, checks, line split and fault cause
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_agu (
    // address stage
    input  wire [      `NB_XLEN-1:0] base,
    input  wire [      `NB_XLEN-1:0] offset,
    input  wire [    `NB_SIZE_W-1:0] size,
    input  wire                      atomic,
    // verilator lint_off UNUSEDSIGNAL
    // The cause is chosen from xl_store in the translation stage, so the
    // address stage has no use for the op direction.
    input  wire                      store,
    // verilator lint_on UNUSEDSIGNAL
    output wire [      `NB_VA_W-1:0] va,
    output wire [      `NB_VA_W-1:0] va_hi,
    output wire                      line_cross,
    output wire [`NB_LINE_BYTES-1:0] mask_lo,
    output wire [`NB_LINE_BYTES-1:0] mask_hi,
    output wire                      misaligned,
    output wire                      noncanon,

    // translation stage
    input  wire                       xl_store,
    input  wire                       xl_atomic,
    input  wire                       xl_misaligned,
    input  wire                       xl_noncanon,
    input  wire                       tlb_hit,
    input  wire [`NB_TLB_FAULT_W-1:0] tlb_fault,
    input  wire                       tlb_io,
    output wire                       xl_fault,
    output wire [    `NB_CAUSE_W-1:0] xl_cause
);

    localparam OFF_W = `NB_LINE_OFF_W;
    localparam LINE_BYTES = `NB_LINE_BYTES;
    localparam CANON_MSB = 47;
    localparam LINE_NUM_W = `NB_VA_W - OFF_W;

    // ========================================================================
    // Address
    // ========================================================================
    wire [       OFF_W-1:0] line_off;
    wire [         OFF_W:0] last_byte;
    wire [             7:0] size_bytes;
    wire [             2:0] align_bits;
    wire [2*LINE_BYTES-1:0] span_mask;
    wire [         OFF_W:0] low_sum;
    wire [  LINE_NUM_W-1:0] next_line;

    assign va         = base + offset;
    assign low_sum    = {1'b0, base[OFF_W-1:0]} + {1'b0, offset[OFF_W-1:0]};
    assign line_off   = low_sum[OFF_W-1:0];

    // access bytes as a thermometer, and the size minus one
    assign size_bytes = (size == `NB_SZ_BYTE) ? 8'h01 :
                        (size == `NB_SZ_HALF) ? 8'h03 :
                        (size == `NB_SZ_WORD) ? 8'h0f : 8'hff;
    assign align_bits = {size == `NB_SZ_DOUBLE, size[1], size != `NB_SZ_BYTE};

    // line crossing
    assign last_byte  = {1'b0, line_off} + {{(OFF_W - 2) {1'b0}}, align_bits};
    assign line_cross = last_byte[OFF_W];

    // byte masks of both lines
    assign span_mask  = {{(2 * LINE_BYTES - 8) {1'b0}}, size_bytes} << line_off;
    assign mask_lo    = span_mask[LINE_BYTES-1:0];
    assign mask_hi    = span_mask[2*LINE_BYTES-1:LINE_BYTES];

    // The next line is a separate add with the offset carry and one more,
    // so it does not wait for the full sum to be incremented.
    assign next_line  = base[`NB_VA_W-1:OFF_W] + offset[`NB_VA_W-1:OFF_W] +
                        {{(LINE_NUM_W - 1) {1'b0}}, low_sum[OFF_W]} +
                        {{(LINE_NUM_W - 1) {1'b0}}, 1'b1};
    assign va_hi      = {next_line, {OFF_W{1'b0}}};

    // checks
    assign misaligned = atomic & (|(low_sum[2:0] & align_bits));
    assign noncanon   = ~((&va[`NB_VA_W-1:CANON_MSB]) | ~(|va[`NB_VA_W-1:CANON_MSB]));

    // ========================================================================
    // Translation fault
    // ========================================================================
    wire                   tlb_page;
    wire                   tlb_access;
    wire                   io_atomic;
    wire [`NB_CAUSE_W-1:0] cause_ld;
    wire [`NB_CAUSE_W-1:0] cause_st;

    // a miss carries no fault
    assign tlb_page   = tlb_hit & (tlb_fault == `NB_TLB_PAGE);
    assign tlb_access = tlb_hit & (tlb_fault == `NB_TLB_ACCESS);

    // LR, SC and AMO need a cacheable line to lock, so an IO page is an
    // access fault for them
    assign io_atomic  = xl_atomic & tlb_hit & (tlb_fault == `NB_TLB_OK) & tlb_io;

    assign xl_fault   = xl_misaligned | xl_noncanon | tlb_page | tlb_access | io_atomic;

    // misaligned, then non-canonical and page faults, then access
    assign cause_ld   = xl_misaligned            ? `NB_CAUSE_LD_MISALIGN :
                        (xl_noncanon | tlb_page) ? `NB_CAUSE_LD_PAGE     :
                                                   `NB_CAUSE_LD_ACCESS;
    assign cause_st   = xl_misaligned            ? `NB_CAUSE_ST_MISALIGN :
                        (xl_noncanon | tlb_page) ? `NB_CAUSE_ST_PAGE     :
                                                   `NB_CAUSE_ST_ACCESS;
    assign xl_cause   = xl_store ? cause_st : cause_ld;

endmodule
