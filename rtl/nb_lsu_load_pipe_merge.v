// ============================================================================
// nb_lsu_load_pipe_merge.v : load pipe merge, align and result stage
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_pipe_merge #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter EPOCH_W = `NB_EPOCH_W,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W = SQ_IDX_W + 1,
    parameter GRAN_SET_W = `NB_GRAN_SET_W
) (
    input wire clk,
    input wire rst,

    // L2 stage
    input wire                     l2_vld,
    input wire                     l2_live,
    input wire                     l2_wake,
    input wire                     l2_kill,
    input wire [    `NB_TAG_W-1:0] l2_tag,
    input wire [     LQ_IDX_W-1:0] l2_idx,
    input wire [     `NB_OP_W-1:0] l2_op,
    input wire [   `NB_SIZE_W-1:0] l2_size,
    input wire                     l2_signed,
    input wire                     l2_pred_vld,
    input wire [     SQ_PTR_W-1:0] l2_pred_sq,
    input wire [     `NB_VA_W-1:0] l2_va,
    input wire [     `NB_VA_W-1:0] l2_va0,
    input wire                     l2_split,
    input wire                     l2_high,
    input wire [`NB_WIN_BYTES-1:0] l2_win_mask,
    input wire [      EPOCH_W-1:0] l2_snoop,
    input wire [ `NB_BUCKET_W-1:0] l2_bucket,
    input wire [      EPOCH_W-1:0] l2_fill,
    input wire [      EPOCH_W-1:0] l2_rpl,
    input wire                     l2_wrapped,
    input wire                     l2_wrap,
    input wire [     `NB_PA_W-1:0] l2_pa,
    input wire                     l2_io,
    input wire                     l2_xl_fault,
    input wire [  `NB_CAUSE_W-1:0] l2_xl_cause,
    input wire                     m_tlb_resp_hit,

    // flush match
    output wire [`NB_TAG_W-1:0] l3_tag,
    input  wire                 l3_kill,

    // L1D response
    input wire                       m_l1_resp_valid,
    input wire [     `NB_RESP_W-1:0] m_l1_resp_code,
    input wire [     `NB_MSHR_W-1:0] m_l1_resp_mshr,
    input wire [8*`NB_WIN_BYTES-1:0] m_l1_resp_data,

    // store queue and store buffer search results
    input  wire                       srch_fwd,
    input  wire [       `NB_XLEN-1:0] srch_data,
    input  wire                       srch_wait,
    input  wire [       SQ_PTR_W-1:0] srch_wait_ptr,
    input  wire                       srch_wait_data,
    input  wire                       srch_unres,
    input  wire [ `NB_SSIT_IDX_W-1:0] srch_unres_ssit,
    input  wire [       SQ_PTR_W-1:0] srch_bound,
    output wire [       SQ_PTR_W-1:0] pred_ptr,
    input  wire                       pred_pending,
    input  wire [8*`NB_WIN_BYTES-1:0] sbs_data,
    input  wire [  `NB_WIN_BYTES-1:0] sbs_mask,

    // epoch wraps
    input wire [`NB_BUCKETS-1:0] snoop_wrap,
    input wire                   fill_wrap,
    input wire                   rpl_wrap,
    input wire                   seq_wrap,

    // wake events
    input wire                walk_done,
    input wire [SQ_PTR_W-1:0] sq_head_ptr,
    input wire                sq_data_valid,
    input wire [SQ_IDX_W-1:0] sq_data_idx,

    // load result port
    output wire                 m_ld_wb_valid,
    output wire [`NB_TAG_W-1:0] m_ld_wb_tag,
    output wire [ `NB_XLEN-1:0] m_ld_wb_data,
    output wire                 m_ld_wb_fault,
    output wire                 m_ld_cancel,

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
    localparam XLEN = `NB_XLEN;
    localparam OFF_W = `NB_LINE_OFF_W;
    localparam WBYTES = `NB_WIN_BYTES;
    localparam SIZE_W = `NB_SIZE_W;
    localparam OP_W = `NB_OP_W;
    localparam CAUSE_W = `NB_CAUSE_W;
    localparam MSHR_W = `NB_MSHR_W;
    localparam SSIT_W = `NB_SSIT_IDX_W;
    localparam BUCKET_W = `NB_BUCKET_W;
    localparam WAKE_W = `NB_WAKE_W;
    localparam GRAN_W = `NB_GRAN_W;

    // ========================================================================
    // L3: data merge, decision, writeback and entry write
    // ========================================================================
    reg  [   TAG_W-1:0] l3_tag_reg;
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

    assign l2_keep = l2_vld & (l2_live & ~l2_kill | l2_wake);

    always @(posedge clk) begin
        if (rst) begin
            l3_vld_reg  <= 1'b0;
            l3_live_reg <= 1'b0;
            l3_wake_reg <= 1'b0;
        end else begin
            l3_vld_reg  <= l2_keep;
            l3_live_reg <= l2_vld & l2_live & ~l2_kill;
            l3_wake_reg <= l2_vld & l2_wake;
        end
    end

    always @(posedge clk) begin
        if (l2_vld) begin
            l3_tag_reg      <= l2_tag;
            l3_idx_reg      <= l2_idx;
            l3_op_reg       <= l2_op;
            l3_size_reg     <= l2_size;
            l3_signed_reg   <= l2_signed;
            l3_pred_vld_reg <= l2_pred_vld;
            l3_pred_sq_reg  <= l2_pred_sq;
            l3_va_reg       <= l2_va;
            l3_va0_reg      <= l2_va0;
            l3_split_reg    <= l2_split;
            l3_high_reg     <= l2_high;
            l3_win_mask_reg <= l2_win_mask;
            l3_snoop_reg    <= l2_snoop;
            l3_bucket_reg   <= l2_bucket;
            l3_fill_reg     <= l2_fill;
            l3_rpl_reg      <= l2_rpl;
            l3_wrapped_reg  <= l2_wrapped | l2_wrap;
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
    reg  [SQ_PTR_W-1:0] hold_bound_reg;
    reg                 hold_walk_seen_reg;
    reg                 hold_store_seen_reg;

    wire                l3_hold;
    wire                l3_wrap;
    wire [SQ_PTR_W-1:0] half_bound;

    assign l3_wrap = snoop_wrap[l3_bucket_reg] | fill_wrap | rpl_wrap | seq_wrap;

    // a half without an unresolved store has no bound
    assign half_bound = srch_unres ? srch_bound : {SQ_PTR_W{1'b0}};

    // The entry is written a cycle after the first half's L3, so an event
    // that ends the first half's wait in that cycle is kept here and the
    // entry is woken at once. A later event reaches the entry itself.
    reg  [SQ_PTR_W-1:0] sq_head_prev_reg;
    wire                sq_left;
    wire                half_store_seen;

    always @(posedge clk) begin
        if (rst) begin
            sq_head_prev_reg <= {SQ_PTR_W{1'b0}};
        end else begin
            sq_head_prev_reg <= sq_head_ptr;
        end
    end

    // the store queue head moves by at most one entry a cycle
    assign sq_left = (sq_head_ptr != sq_head_prev_reg);
    assign half_store_seen = srch_wait_data ?
        (sq_data_valid & (sq_data_idx == srch_wait_ptr[SQ_IDX_W-1:0])) :
        (sq_left & (sq_head_prev_reg == srch_wait_ptr));

    assign l3_hold = l3_vld_reg & l3_live_reg & l3_split_reg & ~l3_high_reg;

    always @(posedge clk) begin
        if (rst) begin
            hold_fault_reg      <= 1'b0;
            hold_tlb_miss_reg   <= 1'b0;
            hold_io_reg         <= 1'b0;
            hold_wait_reg       <= 1'b0;
            hold_l1_miss_reg    <= 1'b0;
            hold_l1_retry_reg   <= 1'b0;
            hold_fwd_reg        <= 1'b0;
            hold_sb_reg         <= 1'b0;
            hold_unres_reg      <= 1'b0;
            hold_wrapped_reg    <= 1'b0;
            hold_walk_seen_reg  <= 1'b0;
            hold_store_seen_reg <= 1'b0;
        end else if (l3_hold) begin
            hold_fault_reg      <= l3_fault_reg;
            hold_tlb_miss_reg   <= l3_tlb_miss_reg;
            hold_io_reg         <= l3_io_reg;
            hold_wait_reg       <= srch_wait;
            hold_l1_miss_reg    <= half_l1_miss;
            hold_l1_retry_reg   <= half_l1_retry;
            hold_fwd_reg        <= srch_fwd;
            hold_sb_reg         <= half_sb;
            hold_unres_reg      <= srch_unres;
            hold_wrapped_reg    <= l3_wrapped_reg | l3_wrap;
            hold_walk_seen_reg  <= walk_done;
            hold_store_seen_reg <= srch_wait & half_store_seen;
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
            hold_bound_reg     <= half_bound;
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

    // A walk-done for the second half's own miss comes after its L2, so it
    // still reaches the entry.
    assign final_tlb_now = use_hold & hold_tlb_miss_reg & ~l3_tlb_miss_reg & hold_walk_seen_reg;
    assign final_wait_now = ~srch_wait & hold_store_seen_reg;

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

    // ------------------------------------------------------------------------
    // Address check fields
    // ------------------------------------------------------------------------
    // A split keeps the older bound of its halves, which is the larger
    // distance, so the first half's stores are still checked.
    wire              hold_older;
    wire [       3:0] size_bytes;
    wire [       3:0] first_end;
    wire [GRAN_W-1:0] gran0;
    wire [GRAN_W-1:0] gran1;

    assign hold_older = use_hold & (hold_bound_reg > half_bound);
    assign wr_bound = hold_older ? hold_bound_reg : half_bound;

    // An access inside one line that crosses a granule never leaves the
    // line, so only the granule bits within the line are incremented.
    assign size_bytes = (l3_size_reg == `NB_SZ_BYTE) ? 4'd1 :
                        (l3_size_reg == `NB_SZ_HALF) ? 4'd2 :
                        (l3_size_reg == `NB_SZ_WORD) ? 4'd4 : 4'd8;
    assign first_end = {1'b0, wr_pa[2:0]} + size_bytes;
    assign gran0 = wr_pa[PA_W-1:3];
    assign gran1      = l3_split_reg ? {l3_pa_reg[PA_W-1:OFF_W], 3'b000} :
                                       {wr_pa[PA_W-1:OFF_W], wr_pa[OFF_W-1:3] + 3'd1};
    assign wr_gran1_en = l3_split_reg | (first_end > 4'd8);

    nb_lsu_gran_hash #(
        .IDX_W(GRAN_SET_W)
    ) u_hash0 (
        .gran(gran0),
        .idx (wr_gran0)
    );

    nb_lsu_gran_hash #(
        .IDX_W(GRAN_SET_W)
    ) u_hash1 (
        .gran(gran1),
        .idx (wr_gran1)
    );

    // fault report and counters
    assign fault_valid = ~rst & final_live & final_fault;
    assign fault_tag = l3_tag_reg;
    assign fault_cause = final_cause;
    assign fault_vaddr = final_fault_va;

    assign cnt_fwd_sq = ~rst & final_live & final_complete & (srch_fwd | (use_hold & hold_fwd_reg));
    assign cnt_fwd_sb = ~rst & final_live & final_complete & (half_sb | (use_hold & hold_sb_reg));

    assign l3_tag = l3_tag_reg;

endmodule
