// ============================================================================
// nb_lsu_load_pipe_addr.v : load pipe address and split stages
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_pipe_addr #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter EPOCH_W  = `NB_EPOCH_W,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input wire clk,
    input wire rst,

    // load issue port
    input  wire                 s_ld_valid,
    output wire                 s_ld_ready,
    input  wire [`NB_TAG_W-1:0] s_ld_tag,
    input  wire [ LQ_IDX_W-1:0] s_ld_lq_idx,
    input  wire [ `NB_XLEN-1:0] s_ld_base,
    input  wire [ `NB_XLEN-1:0] s_ld_offset,

    // wakeup
    output wire                 m_ld_wake_valid,
    output wire [`NB_TAG_W-1:0] m_ld_wake_tag,

    // DTLB and L1D requests
    output wire                       m_tlb_req_valid,
    output wire [       `NB_VA_W-1:0] m_tlb_req_vaddr,
    output wire                       m_tlb_req_store,
    input  wire                       m_tlb_resp_hit,
    input  wire [`NB_TLB_FAULT_W-1:0] m_tlb_resp_fault,
    input  wire                       m_tlb_resp_io,
    output wire                       m_l1_req_valid,
    output wire [ `NB_PAGE_OFF_W-1:0] m_l1_req_offset,
    output wire [     `NB_SIZE_W-1:0] m_l1_req_size,

    // L0 entry read
    output wire [  LQ_IDX_W-1:0] l0_idx,
    input  wire [`NB_SIZE_W-1:0] l0_size,
    input  wire                  l0_signed,
    input  wire [  `NB_OP_W-1:0] l0_op,
    input  wire [  SQ_PTR_W-1:0] l0_sq_pos,
    input  wire                  l0_pred_valid,
    input  wire [  SQ_PTR_W-1:0] l0_pred_sq,

    // re-issue from the load queue
    input  wire                  rei_valid,
    input  wire [  LQ_IDX_W-1:0] rei_idx,
    input  wire [ `NB_TAG_W-1:0] rei_tag,
    input  wire [  `NB_VA_W-1:0] rei_va,
    input  wire [`NB_SIZE_W-1:0] rei_size,
    input  wire                  rei_signed,
    input  wire [  `NB_OP_W-1:0] rei_op,
    input  wire [  SQ_PTR_W-1:0] rei_sq_pos,
    output wire                  rei_accept,

    // epochs
    input wire [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs,
    input wire [        `NB_BUCKETS-1:0] snoop_wrap,
    input wire                           fill_wrap,
    input wire                           rpl_wrap,
    input wire                           seq_wrap,

    // flush match
    output wire [`NB_TAG_W-1:0] l0_tag,
    input  wire                 l0_kill,
    input  wire                 l1_kill,

    // translation checks of the access in L2
    input  wire                   l2_lr,
    input  wire                   l2_misaligned,
    input  wire                   l2_noncanon,
    output wire                   l2_xl_fault,
    output wire [`NB_CAUSE_W-1:0] l2_xl_cause,

    // L1 stage
    output wire                      l1_vld,
    output wire                      l1_wake,
    output wire [     `NB_TAG_W-1:0] l1_tag,
    output wire [      LQ_IDX_W-1:0] l1_idx,
    output wire [      `NB_OP_W-1:0] l1_op,
    output wire [    `NB_SIZE_W-1:0] l1_size,
    output wire                      l1_signed,
    output wire [      SQ_PTR_W-1:0] l1_sq_pos,
    output wire                      l1_pred_vld,
    output wire [      SQ_PTR_W-1:0] l1_pred_sq,
    output wire [      `NB_VA_W-1:0] l1_va,
    output wire [      `NB_VA_W-1:0] l1_va0,
    output wire                      l1_split,
    output wire                      l1_high,
    output wire [`NB_LINE_BYTES-1:0] l1_mask,
    output wire [ `NB_WIN_BYTES-1:0] l1_win_mask,
    output wire                      l1_misaligned,
    output wire                      l1_noncanon,
    output wire [  `NB_BUCKET_W-1:0] l1_bucket,
    output wire [       EPOCH_W-1:0] l1_snoop,
    output wire                      l1_wrap
);

    localparam TAG_W = `NB_TAG_W;
    localparam VA_W = `NB_VA_W;
    localparam XLEN = `NB_XLEN;
    localparam OFF_W = `NB_LINE_OFF_W;
    localparam LBYTES = `NB_LINE_BYTES;
    localparam WBYTES = `NB_WIN_BYTES;
    localparam SIZE_W = `NB_SIZE_W;
    localparam OP_W = `NB_OP_W;
    localparam PGOFF_W = `NB_PAGE_OFF_W;
    localparam CANON_MSB = 47;

    reg  [   TAG_W-1:0] l1_tag_reg;

    // ========================================================================
    // L0: issue or re-issue, address add
    // ========================================================================
    reg                 ready_reg;
    reg                 l1_vld_reg;
    reg                 l1_split_reg;
    reg                 l1_high_reg;
    wire                l1_first;
    wire                rei_take;
    wire                issue_take;
    wire                l0_take;
    wire [  SIZE_W-1:0] l0_sel_size;
    wire                l0_sel_signed;
    wire [    OP_W-1:0] l0_sel_op;
    wire [SQ_PTR_W-1:0] l0_sel_sq_pos;
    wire [LQ_IDX_W-1:0] l0_sel_idx;
    wire [    XLEN-1:0] agu_base;
    wire [    XLEN-1:0] agu_offset;
    wire                l0_lr;
    wire [    VA_W-1:0] agu_va;
    wire                agu_cross;
    wire [  LBYTES-1:0] agu_mask_lo;
    // verilator lint_off UNUSEDSIGNAL
    // The second line starts at offset zero and holds at most seven bytes, so
    // only the line number of va_hi and the low byte of mask_hi are kept.
    wire [    VA_W-1:0] agu_va_hi;
    wire [  LBYTES-1:0] agu_mask_hi;
    // verilator lint_on UNUSEDSIGNAL
    wire                agu_misaligned;
    wire                agu_noncanon;
    wire                l0_split;
    wire [         7:0] l0_size_bytes;
    wire [  WBYTES-1:0] l0_win_span;
    wire [  WBYTES-1:0] l0_win_mask;

    // a split first half in L1 takes the next L1 slot for its second half
    assign l1_first      = l1_vld_reg & l1_split_reg & ~l1_high_reg;

    assign rei_accept    = ~rst & ~l1_first;
    assign s_ld_ready    = ~rst & ready_reg & ~rei_valid;

    assign rei_take      = rei_valid & rei_accept;
    assign issue_take    = s_ld_valid & s_ld_ready;
    assign l0_take       = rei_take | issue_take;

    // entry read, with the re-issued entry taking the port
    assign l0_idx        = rei_valid ? rei_idx : s_ld_lq_idx;
    assign l0_tag        = rei_valid ? rei_tag : s_ld_tag;
    assign l0_sel_idx    = l0_idx;
    assign l0_sel_size   = rei_valid ? rei_size : l0_size;
    assign l0_sel_signed = rei_valid ? rei_signed : l0_signed;
    assign l0_sel_op     = rei_valid ? rei_op : l0_op;
    assign l0_sel_sq_pos = rei_valid ? rei_sq_pos : l0_sq_pos;

    assign agu_base      = rei_valid ? rei_va : s_ld_base;
    assign agu_offset    = rei_valid ? {XLEN{1'b0}} : s_ld_offset;
    assign l0_lr         = (l0_sel_op == `NB_OP_LR);

    nb_lsu_agu u_agu (
        .base         (agu_base),
        .offset       (agu_offset),
        .size         (l0_sel_size),
        .atomic       (l0_lr),
        .store        (1'b0),
        .va           (agu_va),
        .va_hi        (agu_va_hi),
        .line_cross   (agu_cross),
        .mask_lo      (agu_mask_lo),
        .mask_hi      (agu_mask_hi),
        .misaligned   (agu_misaligned),
        .noncanon     (agu_noncanon),
        .xl_store     (1'b0),
        .xl_atomic    (l2_lr),
        .xl_misaligned(l2_misaligned),
        .xl_noncanon  (l2_noncanon),
        .tlb_hit      (m_tlb_resp_hit),
        .tlb_fault    (m_tlb_resp_fault),
        .tlb_io       (m_tlb_resp_io),
        .xl_fault     (l2_xl_fault),
        .xl_cause     (l2_xl_cause)
    );

    // A misaligned atomic faults on its first pass, so it is never split.
    assign l0_split = agu_cross & ~agu_misaligned;

    // bytes of the first half in the 16-byte read window
    assign l0_size_bytes = (l0_sel_size == `NB_SZ_BYTE) ? 8'h01 :
                           (l0_sel_size == `NB_SZ_HALF) ? 8'h03 :
                           (l0_sel_size == `NB_SZ_WORD) ? 8'h0f : 8'hff;

    assign l0_win_span = {8'h00, l0_size_bytes} << agu_va[2:0];
    assign l0_win_mask = l0_split ? {8'h00, l0_win_span[7:0]} : l0_win_span;

    // ========================================================================
    // L1: DTLB and L1D requests, wakeup, epoch stamps
    // ========================================================================
    reg                   l1_wake_reg;
    reg  [  LQ_IDX_W-1:0] l1_idx_reg;
    reg  [      OP_W-1:0] l1_op_reg;
    reg  [    SIZE_W-1:0] l1_size_reg;
    reg                   l1_signed_reg;
    reg  [  SQ_PTR_W-1:0] l1_sq_pos_reg;
    reg                   l1_pred_vld_reg;
    reg  [  SQ_PTR_W-1:0] l1_pred_sq_reg;
    reg  [      VA_W-1:0] l1_va_reg;
    reg  [      VA_W-1:0] l1_va0_reg;
    reg  [VA_W-OFF_W-1:0] l1_va_hi_reg;
    reg  [    LBYTES-1:0] l1_mask_reg;
    reg  [           7:0] l1_mask_hi_reg;
    reg  [    WBYTES-1:0] l1_win_mask_reg;
    reg                   l1_misaligned_reg;
    reg                   l1_noncanon_reg;

    wire                  l1_vld_next;
    wire                  l1_second;
    wire                  l1_hi_noncanon;
    wire [      VA_W-1:0] l1_hi_va;

    // second half of a split, formed from the first half in L1
    assign l1_second      = l1_first & ~l1_kill;
    assign l1_hi_va       = {l1_va_hi_reg, {OFF_W{1'b0}}};
    assign l1_hi_noncanon = ~((&l1_hi_va[VA_W-1:CANON_MSB]) | ~(|l1_hi_va[VA_W-1:CANON_MSB]));

    assign l1_vld_next    = l1_second | (l0_take & ~l0_kill);

    // ready falls for the cycle whose next L1 slot holds a second half
    always @(posedge clk) begin
        if (rst) begin
            ready_reg    <= 1'b0;
            l1_vld_reg   <= 1'b0;
            l1_split_reg <= 1'b0;
            l1_high_reg  <= 1'b0;
            l1_wake_reg  <= 1'b0;
        end else begin
            ready_reg    <= ~(l0_take & l0_split);
            l1_vld_reg   <= l1_vld_next;
            l1_split_reg <= l1_second | l0_split;
            l1_high_reg  <= l1_second;
            l1_wake_reg  <= ~l1_second & (l0_sel_op == `NB_OP_LOAD) & ~l0_split & ~agu_noncanon;
        end
    end

    always @(posedge clk) begin
        if (l1_second) begin
            l1_va_reg       <= l1_hi_va;
            l1_mask_reg     <= {{(LBYTES - 8) {1'b0}}, l1_mask_hi_reg};
            l1_win_mask_reg <= {8'h00, l1_mask_hi_reg};
            l1_noncanon_reg <= l1_hi_noncanon;
        end else if (l0_take) begin
            l1_tag_reg        <= l0_tag;
            l1_idx_reg        <= l0_sel_idx;
            l1_op_reg         <= l0_sel_op;
            l1_size_reg       <= l0_sel_size;
            l1_signed_reg     <= l0_sel_signed;
            l1_sq_pos_reg     <= l0_sel_sq_pos;
            l1_pred_vld_reg   <= l0_pred_valid;
            l1_pred_sq_reg    <= l0_pred_sq;
            l1_va_reg         <= agu_va;
            l1_va0_reg        <= agu_va;
            l1_va_hi_reg      <= agu_va_hi[VA_W-1:OFF_W];
            l1_mask_reg       <= agu_mask_lo;
            l1_mask_hi_reg    <= agu_mask_hi[7:0];
            l1_win_mask_reg   <= l0_win_mask;
            l1_misaligned_reg <= agu_misaligned;
            l1_noncanon_reg   <= agu_noncanon;
        end
    end

    // requests
    assign m_tlb_req_valid = ~rst & l1_vld_reg;
    assign m_tlb_req_vaddr = l1_va_reg;
    assign m_tlb_req_store = 1'b0;
    assign m_l1_req_valid  = ~rst & l1_vld_reg;
    assign m_l1_req_offset = l1_va_reg[PGOFF_W-1:0];
    assign m_l1_req_size   = l1_size_reg;

    // no early wakeup for a split, LR or non-canonical access
    assign m_ld_wake_valid = ~rst & l1_vld_reg & l1_wake_reg;
    assign m_ld_wake_tag   = l1_tag_reg;

    // stamps before this cycle's events
    assign l1_bucket       = `NB_BUCKET_OF(l1_va_reg);
    assign l1_snoop        = snoop_epochs[l1_bucket*EPOCH_W+:EPOCH_W];
    assign l1_wrap         = snoop_wrap[l1_bucket] | fill_wrap | rpl_wrap | seq_wrap;

    // ========================================================================
    // L1 stage to L2
    // ========================================================================
    assign l1_vld          = l1_vld_reg;
    assign l1_split        = l1_split_reg;
    assign l1_high         = l1_high_reg;
    assign l1_wake         = l1_wake_reg;
    assign l1_tag          = l1_tag_reg;
    assign l1_idx          = l1_idx_reg;
    assign l1_op           = l1_op_reg;
    assign l1_size         = l1_size_reg;
    assign l1_signed       = l1_signed_reg;
    assign l1_sq_pos       = l1_sq_pos_reg;
    assign l1_pred_vld     = l1_pred_vld_reg;
    assign l1_pred_sq      = l1_pred_sq_reg;
    assign l1_va           = l1_va_reg;
    assign l1_va0          = l1_va0_reg;
    assign l1_mask         = l1_mask_reg;
    assign l1_win_mask     = l1_win_mask_reg;
    assign l1_misaligned   = l1_misaligned_reg;
    assign l1_noncanon     = l1_noncanon_reg;

endmodule
