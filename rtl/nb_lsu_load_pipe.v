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
    // verilator lint_off UNUSEDPARAM
    // Pointer widths are kept so that every LSU unit takes one parameter list.
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    // verilator lint_on UNUSEDPARAM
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

    // load result port
    output wire                 m_ld_wake_valid,
    output wire [`NB_TAG_W-1:0] m_ld_wake_tag,
    output wire                 m_ld_wb_valid,
    output wire [`NB_TAG_W-1:0] m_ld_wb_tag,
    output wire [ `NB_XLEN-1:0] m_ld_wb_data,
    output wire                 m_ld_wb_fault,
    output wire                 m_ld_cancel,

    // DTLB port
    output wire                       m_tlb_req_valid,
    output wire [       `NB_VA_W-1:0] m_tlb_req_vaddr,
    output wire                       m_tlb_req_store,
    input  wire                       m_tlb_resp_hit,
    input  wire [       `NB_PA_W-1:0] m_tlb_resp_paddr,
    input  wire [`NB_TLB_FAULT_W-1:0] m_tlb_resp_fault,
    input  wire                       m_tlb_resp_io,

    // L1D load read port
    output wire                               m_l1_req_valid,
    output wire [         `NB_PAGE_OFF_W-1:0] m_l1_req_offset,
    output wire [             `NB_SIZE_W-1:0] m_l1_req_size,
    output wire [`NB_PA_W-`NB_PAGE_OFF_W-1:0] m_l1_tag_ppn,
    output wire                               m_l1_tag_kill,
    input  wire                               m_l1_resp_valid,
    input  wire [             `NB_RESP_W-1:0] m_l1_resp_code,
    input  wire [             `NB_MSHR_W-1:0] m_l1_resp_mshr,
    input  wire [        8*`NB_WIN_BYTES-1:0] m_l1_resp_data,

    // flush and head
    input wire                 flush_valid,
    input wire [`NB_TAG_W-1:0] flush_tag,
    input wire [`NB_TAG_W-1:0] head_tag,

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

    // store queue search
    output wire                      srch_valid,
    output wire [    `NB_LINE_W-1:0] srch_line,
    output wire [`NB_LINE_BYTES-1:0] srch_mask,
    output wire [`NB_LINE_OFF_W-1:0] srch_off,
    output wire [      SQ_PTR_W-1:0] srch_sq_pos,
    input  wire                      srch_fwd,
    input  wire [      `NB_XLEN-1:0] srch_data,
    input  wire                      srch_wait,
    input  wire [      SQ_PTR_W-1:0] srch_wait_ptr,
    input  wire                      srch_wait_data,
    input  wire                      srch_unres,
    input  wire [`NB_SSIT_IDX_W-1:0] srch_unres_ssit,
    output wire [      SQ_PTR_W-1:0] pred_ptr,
    input  wire                      pred_pending,

    // store buffer search
    output wire                       sbs_valid,
    output wire [     `NB_LINE_W-1:0] sbs_line,
    output wire [                2:0] sbs_dw,
    input  wire [8*`NB_WIN_BYTES-1:0] sbs_data,
    input  wire [  `NB_WIN_BYTES-1:0] sbs_mask,

    // epochs
    input wire [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs,
    input wire [            EPOCH_W-1:0] fill_epoch,
    input wire [            EPOCH_W-1:0] rpl_epoch,
    input wire [        `NB_BUCKETS-1:0] snoop_wrap,
    input wire                           fill_wrap,
    input wire                           rpl_wrap,

    // L3 entry write
    output wire                      wr_valid,
    output wire [      LQ_IDX_W-1:0] wr_idx,
    output wire                      wr_done,
    output wire                      wr_fault,
    output wire [    `NB_WAKE_W-1:0] wr_wake,
    output wire [      SQ_PTR_W-1:0] wr_wake_id,
    output wire                      wr_wake_data,
    output wire                      wr_wake_now,
    output wire [      `NB_VA_W-1:0] wr_va,
    output wire [      `NB_PA_W-1:0] wr_pa,
    output wire [    `NB_LINE_W-1:0] wr_pa_hi,
    output wire                      wr_split,
    output wire                      wr_io,
    output wire [      `NB_XLEN-1:0] wr_value,
    output wire                      wr_unres,
    output wire [`NB_SSIT_IDX_W-1:0] wr_unres_ssit,
    output wire [       EPOCH_W-1:0] wr_snoop0,
    output wire [       EPOCH_W-1:0] wr_snoop1,
    output wire [  `NB_BUCKET_W-1:0] wr_bucket0,
    output wire [  `NB_BUCKET_W-1:0] wr_bucket1,
    output wire [       EPOCH_W-1:0] wr_fill,
    output wire [       EPOCH_W-1:0] wr_rpl,
    output wire                      wr_wrapped,

    // fault report and counters
    output wire                   fault_valid,
    output wire [  `NB_TAG_W-1:0] fault_tag,
    output wire [`NB_CAUSE_W-1:0] fault_cause,
    output wire [   `NB_VA_W-1:0] fault_vaddr,
    output wire                   cnt_fwd_sq,
    output wire                   cnt_fwd_sb
);

    localparam TAG_W = `NB_TAG_W;
    localparam VA_W = `NB_VA_W;
    localparam PA_W = `NB_PA_W;
    localparam XLEN = `NB_XLEN;
    localparam OFF_W = `NB_LINE_OFF_W;
    localparam LBYTES = `NB_LINE_BYTES;
    localparam WBYTES = `NB_WIN_BYTES;
    localparam SIZE_W = `NB_SIZE_W;
    localparam OP_W = `NB_OP_W;
    localparam CAUSE_W = `NB_CAUSE_W;
    localparam MSHR_W = `NB_MSHR_W;
    localparam SSIT_W = `NB_SSIT_IDX_W;
    localparam BUCKET_W = `NB_BUCKET_W;
    localparam WAKE_W = `NB_WAKE_W;
    localparam PGOFF_W = `NB_PAGE_OFF_W;
    localparam CANON_MSB = 47;

    // ========================================================================
    // Flush match per stage
    // ========================================================================
    wire [TAG_W-1:0] flush_age;
    wire [TAG_W-1:0] l0_age;
    wire [TAG_W-1:0] l1_age;
    wire [TAG_W-1:0] l2_age;
    wire [TAG_W-1:0] l3_age;
    wire             l0_kill;
    wire             l1_kill;
    wire             l2_kill;
    wire             l3_kill;

    wire [TAG_W-1:0] l0_tag;
    reg  [TAG_W-1:0] l1_tag_reg;
    reg  [TAG_W-1:0] l2_tag_reg;
    reg  [TAG_W-1:0] l3_tag_reg;

    assign flush_age = flush_tag - head_tag;
    assign l0_age    = l0_tag - head_tag;
    assign l1_age    = l1_tag_reg - head_tag;
    assign l2_age    = l2_tag_reg - head_tag;
    assign l3_age    = l3_tag_reg - head_tag;
    assign l0_kill   = flush_valid & (l0_age >= flush_age);
    assign l1_kill   = flush_valid & (l1_age >= flush_age);
    assign l2_kill   = flush_valid & (l2_age >= flush_age);
    assign l3_kill   = flush_valid & (l3_age >= flush_age);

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
    reg                 l2_misaligned_reg;
    reg                 l2_noncanon_reg;
    wire                l2_lr;
    wire                l2_xl_fault;
    wire [ CAUSE_W-1:0] l2_xl_cause;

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
        .xl_misaligned(l2_misaligned_reg),
        .xl_noncanon  (l2_noncanon_reg),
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
    wire [BUCKET_W-1:0] l1_bucket;
    wire [ EPOCH_W-1:0] l1_snoop;
    wire                l1_wrap;

    assign l1_bucket = `NB_BUCKET_OF(l1_va_reg);
    assign l1_snoop  = snoop_epochs[l1_bucket*EPOCH_W+:EPOCH_W];
    assign l1_wrap   = snoop_wrap[l1_bucket] | fill_wrap | rpl_wrap;

    // ========================================================================
    // L2: translation, tag and kill, store queue and store buffer search
    // ========================================================================
    reg                 l2_vld_reg;
    reg                 l2_req_reg;
    reg                 l2_live_reg;
    reg                 l2_wake_reg;
    reg  [LQ_IDX_W-1:0] l2_idx_reg;
    reg  [    OP_W-1:0] l2_op_reg;
    reg  [  SIZE_W-1:0] l2_size_reg;
    reg                 l2_signed_reg;
    reg  [SQ_PTR_W-1:0] l2_sq_pos_reg;
    reg                 l2_pred_vld_reg;
    reg  [SQ_PTR_W-1:0] l2_pred_sq_reg;
    reg  [    VA_W-1:0] l2_va_reg;
    reg  [    VA_W-1:0] l2_va0_reg;
    reg                 l2_split_reg;
    reg                 l2_high_reg;
    reg  [  LBYTES-1:0] l2_mask_reg;
    reg  [  WBYTES-1:0] l2_win_mask_reg;
    reg  [ EPOCH_W-1:0] l2_snoop_reg;
    reg  [BUCKET_W-1:0] l2_bucket_reg;
    reg  [ EPOCH_W-1:0] l2_fill_reg;
    reg  [ EPOCH_W-1:0] l2_rpl_reg;
    reg                 l2_wrapped_reg;

    wire                l1_keep;

    // a flushed op stays only to cancel its wakeup
    assign l1_keep = l1_vld_reg & (~l1_kill | l1_wake_reg);

    always @(posedge clk) begin
        if (rst) begin
            l2_vld_reg  <= 1'b0;
            l2_req_reg  <= 1'b0;
            l2_live_reg <= 1'b0;
            l2_wake_reg <= 1'b0;
        end else begin
            l2_vld_reg  <= l1_keep;
            l2_req_reg  <= l1_vld_reg;
            l2_live_reg <= l1_vld_reg & ~l1_kill;
            l2_wake_reg <= l1_vld_reg & l1_wake_reg;
        end
    end

    always @(posedge clk) begin
        if (l1_vld_reg) begin
            l2_tag_reg        <= l1_tag_reg;
            l2_idx_reg        <= l1_idx_reg;
            l2_op_reg         <= l1_op_reg;
            l2_size_reg       <= l1_size_reg;
            l2_signed_reg     <= l1_signed_reg;
            l2_sq_pos_reg     <= l1_sq_pos_reg;
            l2_pred_vld_reg   <= l1_pred_vld_reg;
            l2_pred_sq_reg    <= l1_pred_sq_reg;
            l2_va_reg         <= l1_va_reg;
            l2_va0_reg        <= l1_va0_reg;
            l2_split_reg      <= l1_split_reg;
            l2_high_reg       <= l1_high_reg;
            l2_mask_reg       <= l1_mask_reg;
            l2_win_mask_reg   <= l1_win_mask_reg;
            l2_misaligned_reg <= l1_misaligned_reg;
            l2_noncanon_reg   <= l1_noncanon_reg;
            l2_snoop_reg      <= l1_snoop;
            l2_bucket_reg     <= l1_bucket;
            l2_fill_reg       <= fill_epoch;
            l2_rpl_reg        <= rpl_epoch;
            l2_wrapped_reg    <= l1_wrap;
        end
    end

    // translation result
    wire            l2_io;
    wire            l2_access;
    wire [PA_W-1:0] l2_pa;
    wire            l2_wrap;

    assign l2_lr         = (l2_op_reg == `NB_OP_LR);
    assign l2_io         = m_tlb_resp_hit & m_tlb_resp_io;
    assign l2_pa         = m_tlb_resp_paddr;
    assign l2_access     = l2_live_reg & ~l2_kill & m_tlb_resp_hit & ~l2_xl_fault & ~l2_io & ~l2_lr;
    assign l2_wrap       = snoop_wrap[l2_bucket_reg] | fill_wrap | rpl_wrap;

    // killed unless the data can be used, so LR and IO loads never read it
    assign m_l1_tag_ppn  = l2_pa[PA_W-1:PGOFF_W];
    // an op flushed in L1 sent its request too, so it must be killed here
    assign m_l1_tag_kill = l2_req_reg & ~l2_access;

    // searches for this half
    assign srch_valid    = ~rst & l2_vld_reg & l2_live_reg & m_tlb_resp_hit;
    assign srch_line     = l2_pa[PA_W-1:OFF_W];
    assign srch_mask     = l2_mask_reg;
    assign srch_off      = l2_va_reg[OFF_W-1:0];
    assign srch_sq_pos   = l2_sq_pos_reg;

    assign sbs_valid     = srch_valid;
    assign sbs_line      = l2_pa[PA_W-1:OFF_W];
    assign sbs_dw        = l2_va_reg[OFF_W-1:3];

    // ========================================================================
    // L3: data merge, decision, writeback and entry write
    // ========================================================================
    reg                 l3_vld_reg;
    reg                 l3_live_reg;
    reg                 l3_wake_reg;
    reg  [LQ_IDX_W-1:0] l3_idx_reg;
    reg  [    OP_W-1:0] l3_op_reg;
    reg  [  SIZE_W-1:0] l3_size_reg;
    reg                 l3_signed_reg;
    reg                 l3_pred_vld_reg;
    reg  [SQ_PTR_W-1:0] l3_pred_sq_reg;
    reg  [    VA_W-1:0] l3_va_reg;
    reg  [    VA_W-1:0] l3_va0_reg;
    reg                 l3_split_reg;
    reg                 l3_high_reg;
    reg  [  WBYTES-1:0] l3_win_mask_reg;
    reg  [ EPOCH_W-1:0] l3_snoop_reg;
    reg  [BUCKET_W-1:0] l3_bucket_reg;
    reg  [ EPOCH_W-1:0] l3_fill_reg;
    reg  [ EPOCH_W-1:0] l3_rpl_reg;
    reg                 l3_wrapped_reg;
    reg  [    PA_W-1:0] l3_pa_reg;
    reg                 l3_tlb_miss_reg;
    reg                 l3_io_reg;
    reg                 l3_fault_reg;
    reg  [ CAUSE_W-1:0] l3_cause_reg;

    wire                l2_keep;

    assign l2_keep = l2_vld_reg & (l2_live_reg & ~l2_kill | l2_wake_reg);

    always @(posedge clk) begin
        if (rst) begin
            l3_vld_reg  <= 1'b0;
            l3_live_reg <= 1'b0;
            l3_wake_reg <= 1'b0;
        end else begin
            l3_vld_reg  <= l2_keep;
            l3_live_reg <= l2_vld_reg & l2_live_reg & ~l2_kill;
            l3_wake_reg <= l2_vld_reg & l2_wake_reg;
        end
    end

    always @(posedge clk) begin
        if (l2_vld_reg) begin
            l3_tag_reg      <= l2_tag_reg;
            l3_idx_reg      <= l2_idx_reg;
            l3_op_reg       <= l2_op_reg;
            l3_size_reg     <= l2_size_reg;
            l3_signed_reg   <= l2_signed_reg;
            l3_pred_vld_reg <= l2_pred_vld_reg;
            l3_pred_sq_reg  <= l2_pred_sq_reg;
            l3_va_reg       <= l2_va_reg;
            l3_va0_reg      <= l2_va0_reg;
            l3_split_reg    <= l2_split_reg;
            l3_high_reg     <= l2_high_reg;
            l3_win_mask_reg <= l2_win_mask_reg;
            l3_snoop_reg    <= l2_snoop_reg;
            l3_bucket_reg   <= l2_bucket_reg;
            l3_fill_reg     <= l2_fill_reg;
            l3_rpl_reg      <= l2_rpl_reg;
            l3_wrapped_reg  <= l2_wrapped_reg | l2_wrap;
            l3_pa_reg       <= l2_pa;
            l3_tlb_miss_reg <= ~m_tlb_resp_hit;
            l3_io_reg       <= l2_io;
            l3_fault_reg    <= l2_xl_fault;
            l3_cause_reg    <= l2_xl_cause;
        end
    end

    // ------------------------------------------------------------------------
    // Byte merge and alignment
    // ------------------------------------------------------------------------
    wire [2*XLEN-1:0] l3_window;
    wire [  XLEN-1:0] l3_high_src;
    wire [2*XLEN-1:0] l3_funnel_in;
    wire [  XLEN-1:0] l3_funnel_out;
    wire [  XLEN-1:0] l3_aligned;
    wire [       2:0] l3_shift;
    wire [  XLEN-1:0] l3_joined;
    reg  [  XLEN-1:0] l3_value;
    reg  [  XLEN-1:0] hold_data_reg;

    genvar b;
    generate
        for (b = 0; b < WBYTES; b = b + 1) begin : g_merge
            assign l3_window[8*b+:8] = sbs_mask[b] ? sbs_data[8*b+:8] : m_l1_resp_data[8*b+:8];
        end
    endgenerate

    // A high half lands after the first half's bytes, so its bytes enter the
    // upper half of the funnel and share the first byte's shift.
    assign l3_high_src  = srch_fwd ? srch_data : l3_window[XLEN-1:0];
    assign l3_funnel_in = l3_high_reg ? {l3_high_src, l3_window[XLEN-1:0]} : l3_window;
    assign l3_shift     = l3_va0_reg[2:0];
    assign l3_aligned   = (srch_fwd & ~l3_high_reg) ? srch_data : l3_funnel_out;

    generate
        for (b = 0; b < 8; b = b + 1) begin : g_funnel
            assign l3_funnel_out[8*b+:8] = l3_funnel_in[{l3_shift, 3'b000}+8*b+:8];
        end
    endgenerate

    generate
        for (b = 0; b < 8; b = b + 1) begin : g_join
            localparam [3:0] FIRST_LIMIT = 8 - b;
            assign l3_joined[8*b+:8] = (l3_high_reg & ({1'b0, l3_shift} < FIRST_LIMIT)) ?
                                       hold_data_reg[8*b+:8] : l3_aligned[8*b+:8];
        end
    endgenerate

    // sign or zero extension
    wire sign_byte;
    wire sign_half;
    wire sign_word;

    assign sign_byte = l3_signed_reg & l3_joined[7];
    assign sign_half = l3_signed_reg & l3_joined[15];
    assign sign_word = l3_signed_reg & l3_joined[31];

    always @(*) begin
        case (l3_size_reg)
            `NB_SZ_BYTE: l3_value = {{(XLEN - 8) {sign_byte}}, l3_joined[7:0]};
            `NB_SZ_HALF: l3_value = {{(XLEN - 16) {sign_half}}, l3_joined[15:0]};
            `NB_SZ_WORD: l3_value = {{(XLEN - 32) {sign_word}}, l3_joined[31:0]};
            default:     l3_value = l3_joined;
        endcase
    end

    // ------------------------------------------------------------------------
    // This half
    // ------------------------------------------------------------------------
    wire l3_l1_hit;
    wire l3_l1_miss;
    wire l3_need_l1;
    wire half_l1_miss;
    wire half_l1_retry;
    wire half_sb;

    assign l3_l1_hit     = m_l1_resp_valid & (m_l1_resp_code == `NB_RESP_HIT);
    assign l3_l1_miss    = m_l1_resp_valid & (m_l1_resp_code == `NB_RESP_MISS);
    // Store buffer bytes complete a load only with an L1D hit, because an
    // acknowledged entry may still hold bytes of a line invalidated since.
    assign l3_need_l1    = ~srch_fwd;
    assign half_l1_miss  = l3_need_l1 & l3_l1_miss;
    assign half_l1_retry = l3_need_l1 & ~l3_l1_hit & ~l3_l1_miss;
    assign half_sb       = ~srch_fwd & (|(l3_win_mask_reg & sbs_mask));

    // ------------------------------------------------------------------------
    // First half held for the second
    // ------------------------------------------------------------------------
    reg                 hold_fault_reg;
    reg  [ CAUSE_W-1:0] hold_cause_reg;
    reg  [    VA_W-1:0] hold_va_reg;
    reg                 hold_tlb_miss_reg;
    reg                 hold_io_reg;
    reg                 hold_wait_reg;
    reg  [SQ_PTR_W-1:0] hold_wait_ptr_reg;
    reg                 hold_wait_data_reg;
    reg                 hold_l1_miss_reg;
    reg  [  MSHR_W-1:0] hold_mshr_reg;
    reg                 hold_l1_retry_reg;
    reg                 hold_fwd_reg;
    reg                 hold_sb_reg;
    reg                 hold_unres_reg;
    reg  [  SSIT_W-1:0] hold_ssit_reg;
    reg  [    PA_W-1:0] hold_pa_reg;
    reg  [ EPOCH_W-1:0] hold_snoop_reg;
    reg  [BUCKET_W-1:0] hold_bucket_reg;
    reg  [ EPOCH_W-1:0] hold_fill_reg;
    reg  [ EPOCH_W-1:0] hold_rpl_reg;
    reg                 hold_wrapped_reg;

    wire                l3_hold;
    wire                l3_wrap;

    assign l3_wrap = snoop_wrap[l3_bucket_reg] | fill_wrap | rpl_wrap;

    assign l3_hold = l3_vld_reg & l3_live_reg & l3_split_reg & ~l3_high_reg;

    always @(posedge clk) begin
        if (rst) begin
            hold_fault_reg    <= 1'b0;
            hold_tlb_miss_reg <= 1'b0;
            hold_io_reg       <= 1'b0;
            hold_wait_reg     <= 1'b0;
            hold_l1_miss_reg  <= 1'b0;
            hold_l1_retry_reg <= 1'b0;
            hold_fwd_reg      <= 1'b0;
            hold_sb_reg       <= 1'b0;
            hold_unres_reg    <= 1'b0;
            hold_wrapped_reg  <= 1'b0;
        end else if (l3_hold) begin
            hold_fault_reg    <= l3_fault_reg;
            hold_tlb_miss_reg <= l3_tlb_miss_reg;
            hold_io_reg       <= l3_io_reg;
            hold_wait_reg     <= srch_wait;
            hold_l1_miss_reg  <= half_l1_miss;
            hold_l1_retry_reg <= half_l1_retry;
            hold_fwd_reg      <= srch_fwd;
            hold_sb_reg       <= half_sb;
            hold_unres_reg    <= srch_unres;
            hold_wrapped_reg  <= l3_wrapped_reg | l3_wrap;
        end
    end

    always @(posedge clk) begin
        if (l3_hold) begin
            hold_data_reg      <= l3_aligned;
            hold_cause_reg     <= l3_cause_reg;
            hold_va_reg        <= l3_va_reg;
            hold_wait_ptr_reg  <= srch_wait_ptr;
            hold_wait_data_reg <= srch_wait_data;
            hold_mshr_reg      <= m_l1_resp_mshr;
            hold_ssit_reg      <= srch_unres_ssit;
            hold_pa_reg        <= l3_pa_reg;
            hold_snoop_reg     <= l3_snoop_reg;
            hold_bucket_reg    <= l3_bucket_reg;
            hold_fill_reg      <= l3_fill_reg;
            hold_rpl_reg       <= l3_rpl_reg;
        end
    end

    // ------------------------------------------------------------------------
    // Whole access
    // ------------------------------------------------------------------------
    wire                use_hold;
    wire                final_pass;
    wire                final_live;
    wire                final_fault;
    wire [ CAUSE_W-1:0] final_cause;
    wire [    VA_W-1:0] final_fault_va;
    wire                final_tlb;
    wire                final_tlb_now;
    wire                final_io;
    wire                final_head;
    wire                final_pred;
    wire                final_wait;
    wire [SQ_PTR_W-1:0] final_wait_ptr;
    wire                final_wait_data;
    wire                final_wait_now;
    wire                final_l1_miss;
    // verilator lint_off UNUSEDSIGNAL
    // Its top bits go unused in builds whose SQ pointer is narrower.
    wire [  MSHR_W-1:0] final_mshr;
    // verilator lint_on UNUSEDSIGNAL
    wire                final_l1_retry;
    wire                final_complete;
    wire                final_park;
    wire                final_wrapped;
    reg  [  WAKE_W-1:0] final_wake;
    reg  [SQ_PTR_W-1:0] final_wake_id;
    wire [SQ_PTR_W-1:0] mshr_id;

    assign use_hold = l3_split_reg;
    assign final_pass = l3_vld_reg & (~l3_split_reg | l3_high_reg);
    assign final_live = final_pass & l3_live_reg & ~l3_kill;

    // causes of both halves, the first half's fault ahead
    assign final_fault = l3_fault_reg | (use_hold & hold_fault_reg);
    assign final_cause = (use_hold & hold_fault_reg) ? hold_cause_reg : l3_cause_reg;
    assign final_fault_va = (use_hold & hold_fault_reg) ? hold_va_reg : l3_va_reg;
    assign final_tlb = l3_tlb_miss_reg | (use_hold & hold_tlb_miss_reg);
    assign final_io = l3_io_reg | (use_hold & hold_io_reg);
    assign final_head = (l3_op_reg == `NB_OP_LR) | final_io;
    assign final_pred = l3_pred_vld_reg & pred_pending;
    assign final_wait = srch_wait | (use_hold & hold_wait_reg);
    assign final_wait_ptr = srch_wait ? srch_wait_ptr : hold_wait_ptr_reg;
    assign final_wait_data = srch_wait ? srch_wait_data : hold_wait_data_reg;
    assign final_l1_miss = half_l1_miss | (use_hold & hold_l1_miss_reg);
    assign final_mshr = (use_hold & hold_l1_miss_reg) ? hold_mshr_reg : m_l1_resp_mshr;
    assign final_l1_retry = half_l1_retry | (use_hold & hold_l1_retry_reg);

    // The pipe sees no wake events, so a wait found only by the first half of
    // a split may already be over by the entry write. Such an entry is woken
    // at once and simply retries. The second half's own miss response comes
    // no earlier than L2, so a walk-done for it still reaches the entry.
    assign final_tlb_now = use_hold & hold_tlb_miss_reg & ~l3_tlb_miss_reg;
    assign final_wait_now = ~srch_wait;

    assign final_park      = final_tlb | final_head | final_pred | final_wait | final_l1_miss | final_l1_retry;
    assign final_complete = ~final_fault & ~final_park;

    // An MSHR id wider than the pointer is truncated, which can only wake the
    // entry early.
    generate
        if (SQ_PTR_W >= MSHR_W) begin : g_id_wide
            assign mshr_id = {{(SQ_PTR_W - MSHR_W) {1'b0}}, final_mshr};
        end else begin : g_id_narrow
            assign mshr_id = final_mshr[SQ_PTR_W-1:0];
        end
    endgenerate

    // fault, DTLB miss, head, predicted store, store wait, L1D
    always @(*) begin
        final_wake    = `NB_WAKE_NONE;
        final_wake_id = {SQ_PTR_W{1'b0}};
        if (final_fault) begin
            final_wake = `NB_WAKE_NONE;
        end else if (final_tlb) begin
            final_wake = `NB_WAKE_TLB;
        end else if (final_head) begin
            final_wake = `NB_WAKE_HEAD;
        end else if (final_pred) begin
            final_wake    = `NB_WAKE_PRED;
            final_wake_id = l3_pred_sq_reg;
        end else if (final_wait) begin
            final_wake    = `NB_WAKE_STORE;
            final_wake_id = final_wait_ptr;
        end else if (final_l1_miss) begin
            final_wake    = `NB_WAKE_L1_MISS;
            final_wake_id = mshr_id;
        end else if (final_l1_retry) begin
            final_wake = `NB_WAKE_L1_RETRY;
        end
    end

    assign final_wrapped = l3_wrapped_reg | l3_wrap |
                         (use_hold & (hold_wrapped_reg | snoop_wrap[hold_bucket_reg]));

    // results
    wire cancel_live;
    wire cancel_flushed;

    assign cancel_live    = final_live & final_park & ~final_fault;
    assign cancel_flushed = final_pass & ~final_live & l3_wake_reg;

    assign m_ld_wb_valid  = ~rst & final_live & (final_fault | ~final_park);
    assign m_ld_wb_tag    = l3_tag_reg;
    assign m_ld_wb_data   = l3_value;
    assign m_ld_wb_fault  = final_fault;
    assign m_ld_cancel    = ~rst & (cancel_live | cancel_flushed);

    assign pred_ptr       = l3_pred_sq_reg;

    // entry write
    wire now_tlb;
    wire now_store;

    assign now_tlb = (final_wake == `NB_WAKE_TLB) & final_tlb_now;
    assign now_store = (final_wake == `NB_WAKE_STORE) & final_wait_now;

    assign wr_valid = ~rst & final_live;
    assign wr_idx = l3_idx_reg;
    assign wr_done = final_fault | final_complete;
    assign wr_fault = final_fault;
    assign wr_wake = final_wake;
    assign wr_wake_id = final_wake_id;
    assign wr_wake_data = (final_wake == `NB_WAKE_STORE) & final_wait_data;
    assign wr_wake_now = now_tlb | now_store;
    assign wr_va = l3_va0_reg;
    assign wr_pa = use_hold ? hold_pa_reg : l3_pa_reg;
    assign wr_pa_hi = l3_pa_reg[PA_W-1:OFF_W];
    assign wr_split = l3_split_reg;
    assign wr_io = final_io;
    assign wr_value = l3_value;
    assign wr_unres = srch_unres | (use_hold & hold_unres_reg);
    assign wr_unres_ssit = (use_hold & hold_unres_reg) ? hold_ssit_reg : srch_unres_ssit;
    assign wr_snoop0 = use_hold ? hold_snoop_reg : l3_snoop_reg;
    assign wr_bucket0 = use_hold ? hold_bucket_reg : l3_bucket_reg;
    assign wr_snoop1 = l3_snoop_reg;
    assign wr_bucket1 = l3_bucket_reg;
    assign wr_fill = use_hold ? hold_fill_reg : l3_fill_reg;
    assign wr_rpl = use_hold ? hold_rpl_reg : l3_rpl_reg;
    assign wr_wrapped = final_wrapped;

    // fault report and counters
    assign fault_valid = ~rst & final_live & final_fault;
    assign fault_tag = l3_tag_reg;
    assign fault_cause = final_cause;
    assign fault_vaddr = final_fault_va;

    assign cnt_fwd_sq = ~rst & final_live & final_complete & (srch_fwd | (use_hold & hold_fwd_reg));
    assign cnt_fwd_sb = ~rst & final_live & final_complete & (half_sb | (use_hold & hold_sb_reg));

endmodule
