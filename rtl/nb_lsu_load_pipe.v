// ============================================================================
// nb_lsu_load_pipe.v : four-stage load pipe
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_pipe #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter EPOCH_W = `NB_EPOCH_W,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    // verilator lint_off UNUSEDPARAM
    // Pointer widths are kept so that every LSU unit takes one parameter list.
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    // verilator lint_on UNUSEDPARAM
    parameter SQ_PTR_W = SQ_IDX_W + 1,
    parameter GRAN_SET_W = `NB_GRAN_SET_W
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
    input  wire [      SQ_PTR_W-1:0] srch_bound,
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
    input wire                           seq_wrap,

    // wake events
    input wire                walk_done,
    input wire [SQ_PTR_W-1:0] sq_head_ptr,
    input wire                sq_data_valid,
    input wire [SQ_IDX_W-1:0] sq_data_idx,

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
    output wire [      SQ_PTR_W-1:0] wr_bound,
    output wire [    GRAN_SET_W-1:0] wr_gran0,
    output wire [    GRAN_SET_W-1:0] wr_gran1,
    output wire                      wr_gran1_en,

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
    localparam OFF_W = `NB_LINE_OFF_W;
    localparam LBYTES = `NB_LINE_BYTES;
    localparam WBYTES = `NB_WIN_BYTES;
    localparam SIZE_W = `NB_SIZE_W;
    localparam OP_W = `NB_OP_W;
    localparam CAUSE_W = `NB_CAUSE_W;
    localparam BUCKET_W = `NB_BUCKET_W;
    localparam PGOFF_W = `NB_PAGE_OFF_W;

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
    wire [TAG_W-1:0] l1_tag;
    reg  [TAG_W-1:0] l2_tag_reg;
    wire [TAG_W-1:0] l3_tag;

    assign flush_age = flush_tag - head_tag;
    assign l0_age    = l0_tag - head_tag;
    assign l1_age    = l1_tag - head_tag;
    assign l2_age    = l2_tag_reg - head_tag;
    assign l3_age    = l3_tag - head_tag;
    assign l0_kill   = flush_valid & (l0_age >= flush_age);
    assign l1_kill   = flush_valid & (l1_age >= flush_age);
    assign l2_kill   = flush_valid & (l2_age >= flush_age);
    assign l3_kill   = flush_valid & (l3_age >= flush_age);

    // ========================================================================
    // Stage connections
    // ========================================================================
    // checks of the access in L2, made by the address generator
    reg                 l2_misaligned_reg;
    wire                l2_lr;
    reg                 l2_noncanon_reg;
    wire                l2_xl_fault;
    wire [ CAUSE_W-1:0] l2_xl_cause;

    // L1 stage
    wire                l1_vld;
    wire                l1_wake;
    wire [LQ_IDX_W-1:0] l1_idx;
    wire [    OP_W-1:0] l1_op;
    wire [  SIZE_W-1:0] l1_size;
    wire                l1_signed;
    wire [SQ_PTR_W-1:0] l1_sq_pos;
    wire                l1_pred_vld;
    wire [SQ_PTR_W-1:0] l1_pred_sq;
    wire [    VA_W-1:0] l1_va;
    wire [    VA_W-1:0] l1_va0;
    wire                l1_split;
    wire                l1_high;
    wire [  LBYTES-1:0] l1_mask;
    wire [  WBYTES-1:0] l1_win_mask;
    wire                l1_misaligned;
    wire                l1_noncanon;
    wire [BUCKET_W-1:0] l1_bucket;
    wire [ EPOCH_W-1:0] l1_snoop;
    wire                l1_wrap;

    // ========================================================================
    // L0 and L1: issue, address add and split, requests
    // ========================================================================
    nb_lsu_load_pipe_addr #(
        .LQ_DEPTH(LQ_DEPTH),
        .SQ_DEPTH(SQ_DEPTH),
        .EPOCH_W (EPOCH_W),
        .LQ_IDX_W(LQ_IDX_W),
        .SQ_IDX_W(SQ_IDX_W),
        .SQ_PTR_W(SQ_PTR_W)
    ) u_addr (
        .clk             (clk),
        .rst             (rst),
        .s_ld_valid      (s_ld_valid),
        .s_ld_ready      (s_ld_ready),
        .s_ld_tag        (s_ld_tag),
        .s_ld_lq_idx     (s_ld_lq_idx),
        .s_ld_base       (s_ld_base),
        .s_ld_offset     (s_ld_offset),
        .m_ld_wake_valid (m_ld_wake_valid),
        .m_ld_wake_tag   (m_ld_wake_tag),
        .m_tlb_req_valid (m_tlb_req_valid),
        .m_tlb_req_vaddr (m_tlb_req_vaddr),
        .m_tlb_req_store (m_tlb_req_store),
        .m_tlb_resp_hit  (m_tlb_resp_hit),
        .m_tlb_resp_fault(m_tlb_resp_fault),
        .m_tlb_resp_io   (m_tlb_resp_io),
        .m_l1_req_valid  (m_l1_req_valid),
        .m_l1_req_offset (m_l1_req_offset),
        .m_l1_req_size   (m_l1_req_size),
        .l0_idx          (l0_idx),
        .l0_size         (l0_size),
        .l0_signed       (l0_signed),
        .l0_op           (l0_op),
        .l0_sq_pos       (l0_sq_pos),
        .l0_pred_valid   (l0_pred_valid),
        .l0_pred_sq      (l0_pred_sq),
        .rei_valid       (rei_valid),
        .rei_idx         (rei_idx),
        .rei_tag         (rei_tag),
        .rei_va          (rei_va),
        .rei_size        (rei_size),
        .rei_signed      (rei_signed),
        .rei_op          (rei_op),
        .rei_sq_pos      (rei_sq_pos),
        .rei_accept      (rei_accept),
        .snoop_epochs    (snoop_epochs),
        .snoop_wrap      (snoop_wrap),
        .fill_wrap       (fill_wrap),
        .rpl_wrap        (rpl_wrap),
        .seq_wrap        (seq_wrap),
        .l0_tag          (l0_tag),
        .l0_kill         (l0_kill),
        .l1_kill         (l1_kill),
        .l2_lr           (l2_lr),
        .l2_misaligned   (l2_misaligned_reg),
        .l2_noncanon     (l2_noncanon_reg),
        .l2_xl_fault     (l2_xl_fault),
        .l2_xl_cause     (l2_xl_cause),
        .l1_vld          (l1_vld),
        .l1_wake         (l1_wake),
        .l1_tag          (l1_tag),
        .l1_idx          (l1_idx),
        .l1_op           (l1_op),
        .l1_size         (l1_size),
        .l1_signed       (l1_signed),
        .l1_sq_pos       (l1_sq_pos),
        .l1_pred_vld     (l1_pred_vld),
        .l1_pred_sq      (l1_pred_sq),
        .l1_va           (l1_va),
        .l1_va0          (l1_va0),
        .l1_split        (l1_split),
        .l1_high         (l1_high),
        .l1_mask         (l1_mask),
        .l1_win_mask     (l1_win_mask),
        .l1_misaligned   (l1_misaligned),
        .l1_noncanon     (l1_noncanon),
        .l1_bucket       (l1_bucket),
        .l1_snoop        (l1_snoop),
        .l1_wrap         (l1_wrap)
    );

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
    assign l1_keep = l1_vld & (~l1_kill | l1_wake);

    always @(posedge clk) begin
        if (rst) begin
            l2_vld_reg  <= 1'b0;
            l2_req_reg  <= 1'b0;
            l2_live_reg <= 1'b0;
            l2_wake_reg <= 1'b0;
        end else begin
            l2_vld_reg  <= l1_keep;
            l2_req_reg  <= l1_vld;
            l2_live_reg <= l1_vld & ~l1_kill;
            l2_wake_reg <= l1_vld & l1_wake;
        end
    end

    always @(posedge clk) begin
        if (l1_vld) begin
            l2_tag_reg        <= l1_tag;
            l2_idx_reg        <= l1_idx;
            l2_op_reg         <= l1_op;
            l2_size_reg       <= l1_size;
            l2_signed_reg     <= l1_signed;
            l2_sq_pos_reg     <= l1_sq_pos;
            l2_pred_vld_reg   <= l1_pred_vld;
            l2_pred_sq_reg    <= l1_pred_sq;
            l2_va_reg         <= l1_va;
            l2_va0_reg        <= l1_va0;
            l2_split_reg      <= l1_split;
            l2_high_reg       <= l1_high;
            l2_mask_reg       <= l1_mask;
            l2_win_mask_reg   <= l1_win_mask;
            l2_misaligned_reg <= l1_misaligned;
            l2_noncanon_reg   <= l1_noncanon;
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
    assign l2_wrap       = snoop_wrap[l2_bucket_reg] | fill_wrap | rpl_wrap | seq_wrap;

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
    nb_lsu_load_pipe_merge #(
        .LQ_DEPTH(LQ_DEPTH),
        .SQ_DEPTH(SQ_DEPTH),
        .EPOCH_W(EPOCH_W),
        .LQ_IDX_W(LQ_IDX_W),
        .SQ_IDX_W(SQ_IDX_W),
        .SQ_PTR_W(SQ_PTR_W),
        .GRAN_SET_W(GRAN_SET_W)
    ) u_merge (
        .clk            (clk),
        .rst            (rst),
        .l2_vld         (l2_vld_reg),
        .l2_live        (l2_live_reg),
        .l2_wake        (l2_wake_reg),
        .l2_kill        (l2_kill),
        .l2_tag         (l2_tag_reg),
        .l2_idx         (l2_idx_reg),
        .l2_op          (l2_op_reg),
        .l2_size        (l2_size_reg),
        .l2_signed      (l2_signed_reg),
        .l2_pred_vld    (l2_pred_vld_reg),
        .l2_pred_sq     (l2_pred_sq_reg),
        .l2_va          (l2_va_reg),
        .l2_va0         (l2_va0_reg),
        .l2_split       (l2_split_reg),
        .l2_high        (l2_high_reg),
        .l2_win_mask    (l2_win_mask_reg),
        .l2_snoop       (l2_snoop_reg),
        .l2_bucket      (l2_bucket_reg),
        .l2_fill        (l2_fill_reg),
        .l2_rpl         (l2_rpl_reg),
        .l2_wrapped     (l2_wrapped_reg),
        .l2_wrap        (l2_wrap),
        .l2_pa          (l2_pa),
        .l2_io          (l2_io),
        .l2_xl_fault    (l2_xl_fault),
        .l2_xl_cause    (l2_xl_cause),
        .m_tlb_resp_hit (m_tlb_resp_hit),
        .l3_tag         (l3_tag),
        .l3_kill        (l3_kill),
        .m_l1_resp_valid(m_l1_resp_valid),
        .m_l1_resp_code (m_l1_resp_code),
        .m_l1_resp_mshr (m_l1_resp_mshr),
        .m_l1_resp_data (m_l1_resp_data),
        .srch_fwd       (srch_fwd),
        .srch_data      (srch_data),
        .srch_wait      (srch_wait),
        .srch_wait_ptr  (srch_wait_ptr),
        .srch_wait_data (srch_wait_data),
        .srch_unres     (srch_unres),
        .srch_unres_ssit(srch_unres_ssit),
        .srch_bound     (srch_bound),
        .pred_ptr       (pred_ptr),
        .pred_pending   (pred_pending),
        .sbs_data       (sbs_data),
        .sbs_mask       (sbs_mask),
        .snoop_wrap     (snoop_wrap),
        .fill_wrap      (fill_wrap),
        .rpl_wrap       (rpl_wrap),
        .seq_wrap       (seq_wrap),
        .walk_done      (walk_done),
        .sq_head_ptr    (sq_head_ptr),
        .sq_data_valid  (sq_data_valid),
        .sq_data_idx    (sq_data_idx),
        .m_ld_wb_valid  (m_ld_wb_valid),
        .m_ld_wb_tag    (m_ld_wb_tag),
        .m_ld_wb_data   (m_ld_wb_data),
        .m_ld_wb_fault  (m_ld_wb_fault),
        .m_ld_cancel    (m_ld_cancel),
        .wr_valid       (wr_valid),
        .wr_idx         (wr_idx),
        .wr_done        (wr_done),
        .wr_fault       (wr_fault),
        .wr_wake        (wr_wake),
        .wr_wake_id     (wr_wake_id),
        .wr_wake_data   (wr_wake_data),
        .wr_wake_now    (wr_wake_now),
        .wr_va          (wr_va),
        .wr_pa          (wr_pa),
        .wr_pa_hi       (wr_pa_hi),
        .wr_split       (wr_split),
        .wr_io          (wr_io),
        .wr_value       (wr_value),
        .wr_unres       (wr_unres),
        .wr_unres_ssit  (wr_unres_ssit),
        .wr_snoop0      (wr_snoop0),
        .wr_snoop1      (wr_snoop1),
        .wr_bucket0     (wr_bucket0),
        .wr_bucket1     (wr_bucket1),
        .wr_fill        (wr_fill),
        .wr_rpl         (wr_rpl),
        .wr_wrapped     (wr_wrapped),
        .wr_bound       (wr_bound),
        .wr_gran0       (wr_gran0),
        .wr_gran1       (wr_gran1),
        .wr_gran1_en    (wr_gran1_en),
        .fault_valid    (fault_valid),
        .fault_tag      (fault_tag),
        .fault_cause    (fault_cause),
        .fault_vaddr    (fault_vaddr),
        .cnt_fwd_sq     (cnt_fwd_sq),
        .cnt_fwd_sb     (cnt_fwd_sb)
    );

endmodule
