// ============================================================================
// nb_lsu.v : Naseberry load-store unit top level
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu #(
    parameter LQ_DEPTH     = 96,
    parameter SQ_DEPTH     = 64,
    parameter SB_ENTRIES   = 8,
    parameter SSIT_ENTRIES = 2048,
    parameter LFST_ENTRIES = 64,
    parameter EPOCH_W      = `NB_EPOCH_W,
    parameter SEQ_W        = `NB_SEQ_W,
    parameter GRAN_SET_W   = `NB_GRAN_SET_W,
    parameter LQ_IDX_W     = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W     = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W     = LQ_IDX_W + 1,
    parameter SQ_PTR_W     = SQ_IDX_W + 1
) (
    input  wire                          clk,
    input  wire                          rst,

    // ------------------------------------------------------------------------
    // Core and ROB
    // ------------------------------------------------------------------------
    input  wire [3:0]                    s_alloc_valid,
    input  wire [4*`NB_TAG_W-1:0]        s_alloc_tag,
    input  wire [4*`NB_OP_W-1:0]         s_alloc_op,
    input  wire [4*`NB_FUNC_W-1:0]       s_alloc_func,
    input  wire [4*`NB_SIZE_W-1:0]       s_alloc_size,
    input  wire [3:0]                    s_alloc_signed,
    input  wire [3:0]                    s_alloc_aq,
    input  wire [3:0]                    s_alloc_rl,
    input  wire [4*`NB_XLEN-1:0]         s_alloc_pc,
    output wire [4*LQ_IDX_W-1:0]         s_alloc_lq_idx,
    output wire [4*SQ_IDX_W-1:0]         s_alloc_sq_idx,
    output wire [2:0]                    s_alloc_lq_free,
    output wire [2:0]                    s_alloc_sq_free,

    input  wire                          s_ld0_valid,
    output wire                          s_ld0_ready,
    input  wire [`NB_TAG_W-1:0]          s_ld0_tag,
    input  wire [LQ_IDX_W-1:0]           s_ld0_lq_idx,
    input  wire [`NB_XLEN-1:0]           s_ld0_base,
    input  wire [`NB_XLEN-1:0]           s_ld0_offset,

    input  wire                          s_ld1_valid,
    output wire                          s_ld1_ready,
    input  wire [`NB_TAG_W-1:0]          s_ld1_tag,
    input  wire [LQ_IDX_W-1:0]           s_ld1_lq_idx,
    input  wire [`NB_XLEN-1:0]           s_ld1_base,
    input  wire [`NB_XLEN-1:0]           s_ld1_offset,

    input  wire                          s_sta_valid,
    output wire                          s_sta_ready,
    input  wire [`NB_TAG_W-1:0]          s_sta_tag,
    input  wire [SQ_IDX_W-1:0]           s_sta_sq_idx,
    input  wire [`NB_XLEN-1:0]           s_sta_base,
    input  wire [`NB_XLEN-1:0]           s_sta_offset,

    input  wire                          s_std_valid,
    output wire                          s_std_ready,
    input  wire [SQ_IDX_W-1:0]           s_std_sq_idx,
    input  wire [`NB_XLEN-1:0]           s_std_data,

    output wire                          m_ld0_wake_valid,
    output wire [`NB_TAG_W-1:0]          m_ld0_wake_tag,
    output wire                          m_ld0_wb_valid,
    output wire [`NB_TAG_W-1:0]          m_ld0_wb_tag,
    output wire [`NB_XLEN-1:0]           m_ld0_wb_data,
    output wire                          m_ld0_wb_fault,
    output wire                          m_ld0_cancel,

    output wire                          m_ld1_wake_valid,
    output wire [`NB_TAG_W-1:0]          m_ld1_wake_tag,
    output wire                          m_ld1_wb_valid,
    output wire [`NB_TAG_W-1:0]          m_ld1_wb_tag,
    output wire [`NB_XLEN-1:0]           m_ld1_wb_data,
    output wire                          m_ld1_wb_fault,
    output wire                          m_ld1_cancel,

    output wire                          m_late_valid,
    output wire [`NB_TAG_W-1:0]          m_late_tag,
    output wire [`NB_XLEN-1:0]           m_late_data,

    input  wire [3:0]                    s_commit_valid,
    input  wire [4*`NB_TAG_W-1:0]        s_commit_tag,

    output wire [2:0]                    m_cready_lq,
    output wire [2:0]                    m_cready_sq,
    output wire                          m_fault_valid,
    output wire [`NB_TAG_W-1:0]          m_fault_tag,
    output wire [`NB_CAUSE_W-1:0]        m_fault_cause,
    output wire [`NB_VA_W-1:0]           m_fault_vaddr,

    input  wire                          s_flush_valid,
    input  wire [`NB_TAG_W-1:0]          s_flush_tag,
    input  wire [`NB_TAG_W-1:0]          s_head_tag,

    output wire                          m_squash_valid,
    output wire [`NB_TAG_W-1:0]          m_squash_tag,

    // ------------------------------------------------------------------------
    // DTLB ports
    // ------------------------------------------------------------------------
    output wire                          m_tlb0_req_valid,
    output wire [`NB_VA_W-1:0]           m_tlb0_req_vaddr,
    output wire                          m_tlb0_req_store,
    input  wire                          m_tlb0_resp_hit,
    input  wire [`NB_PA_W-1:0]           m_tlb0_resp_paddr,
    input  wire [`NB_TLB_FAULT_W-1:0]    m_tlb0_resp_fault,
    input  wire                          m_tlb0_resp_io,

    output wire                          m_tlb1_req_valid,
    output wire [`NB_VA_W-1:0]           m_tlb1_req_vaddr,
    output wire                          m_tlb1_req_store,
    input  wire                          m_tlb1_resp_hit,
    input  wire [`NB_PA_W-1:0]           m_tlb1_resp_paddr,
    input  wire [`NB_TLB_FAULT_W-1:0]    m_tlb1_resp_fault,
    input  wire                          m_tlb1_resp_io,

    output wire                          m_tlb2_req_valid,
    output wire [`NB_VA_W-1:0]           m_tlb2_req_vaddr,
    output wire                          m_tlb2_req_store,
    input  wire                          m_tlb2_resp_hit,
    input  wire [`NB_PA_W-1:0]           m_tlb2_resp_paddr,
    input  wire [`NB_TLB_FAULT_W-1:0]    m_tlb2_resp_fault,
    input  wire                          m_tlb2_resp_io,

    input  wire                          m_tlb_walk_done,

    // ------------------------------------------------------------------------
    // L1D ports
    // ------------------------------------------------------------------------
    output wire                          m_l1ld0_req_valid,
    output wire [`NB_PAGE_OFF_W-1:0]     m_l1ld0_req_offset,
    output wire [`NB_SIZE_W-1:0]         m_l1ld0_req_size,
    output wire [`NB_PA_W-`NB_PAGE_OFF_W-1:0] m_l1ld0_tag_ppn,
    output wire                          m_l1ld0_tag_kill,
    input  wire                          m_l1ld0_resp_valid,
    input  wire [`NB_RESP_W-1:0]         m_l1ld0_resp_code,
    input  wire [`NB_MSHR_W-1:0]         m_l1ld0_resp_mshr,
    input  wire [8*`NB_WIN_BYTES-1:0]    m_l1ld0_resp_data,

    output wire                          m_l1ld1_req_valid,
    output wire [`NB_PAGE_OFF_W-1:0]     m_l1ld1_req_offset,
    output wire [`NB_SIZE_W-1:0]         m_l1ld1_req_size,
    output wire [`NB_PA_W-`NB_PAGE_OFF_W-1:0] m_l1ld1_tag_ppn,
    output wire                          m_l1ld1_tag_kill,
    input  wire                          m_l1ld1_resp_valid,
    input  wire [`NB_RESP_W-1:0]         m_l1ld1_resp_code,
    input  wire [`NB_MSHR_W-1:0]         m_l1ld1_resp_mshr,
    input  wire [8*`NB_WIN_BYTES-1:0]    m_l1ld1_resp_data,

    output wire                          m_l1rp_req_valid,
    output wire [`NB_PA_W-1:0]           m_l1rp_req_addr,
    output wire [`NB_RKIND_W-1:0]        m_l1rp_req_kind,
    output wire                          m_l1rp_req_mshr_valid,
    output wire [`NB_MSHR_W-1:0]         m_l1rp_req_mshr,
    input  wire                          m_l1rp_resp_valid,
    input  wire [`NB_RESP_W-1:0]         m_l1rp_resp_code,
    input  wire [`NB_MSHR_W-1:0]         m_l1rp_resp_mshr,
    input  wire [8*`NB_WIN_BYTES-1:0]    m_l1rp_resp_data,

    output wire                          m_l1wr_req_valid,
    output wire [`NB_LINE_W-1:0]         m_l1wr_req_line,
    output wire [8*`NB_LINE_BYTES-1:0]   m_l1wr_req_data,
    output wire [`NB_LINE_BYTES-1:0]     m_l1wr_req_mask,
    output wire                          m_l1wr_req_ordered,
    output wire                          m_l1wr_req_unlock,
    output wire                          m_l1wr_req_uncached,
    input  wire                          m_l1wr_resp_valid,
    input  wire [1:0]                    m_l1wr_resp_code,
    input  wire [`NB_MSHR_W-1:0]         m_l1wr_resp_mshr,

    input  wire                          s_l1ev_inv_valid,
    input  wire [`NB_LINE_W-1:0]         s_l1ev_inv_line,
    input  wire                          s_l1ev_fill_valid,
    input  wire [`NB_LINE_W-1:0]         s_l1ev_fill_line,
    input  wire [`NB_MSHR_W-1:0]         s_l1ev_fill_mshr,

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [11:0]                   s_apb_paddr,
    input  wire [31:0]                   s_apb_pwdata,
    output wire [31:0]                   s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr
);

    // ========================================================================
    // Local parameters
    // ========================================================================
    localparam GRAN_TAG_W = `NB_GRAN_W - GRAN_SET_W;

    // ========================================================================
    // Interconnect
    // ========================================================================

    // allocation
    wire [3:0]                   lq_alloc_valid;
    wire [4*LQ_IDX_W-1:0]        lq_alloc_idx;
    wire [4*SQ_PTR_W-1:0]        lq_alloc_sq_pos;
    wire [3:0]                   sq_alloc_valid;
    wire [4*SQ_PTR_W-1:0]        sq_alloc_ptr;
    wire [4*`NB_SSIT_IDX_W-1:0]  alloc_ssit;
    wire [3:0]                   pred_valid;
    wire [4*LQ_IDX_W-1:0]        pred_lq_idx;
    wire [4*SQ_PTR_W-1:0]        pred_sq_ptr;

    // pointers, commit and flush
    wire [LQ_PTR_W-1:0]          lq_head_ptr;
    wire [LQ_PTR_W-1:0]          lq_tail_ptr;
    wire [SQ_PTR_W-1:0]          sq_head_ptr;
    wire [SQ_PTR_W-1:0]          sq_cmt_ptr;
    wire [SQ_PTR_W-1:0]          sq_tail_ptr;
    wire [2:0]                   lq_commit_n;
    wire [2:0]                   sq_commit_n;
    wire [LQ_IDX_W:0]            lq_flush_keep;
    wire [SQ_IDX_W:0]            sq_flush_keep;
    wire [4*`NB_TAG_W-1:0]       lq_head_tags;
    wire [3:0]                   lq_head_valid;
    wire [4*`NB_TAG_W-1:0]       sq_cmt_tags;
    wire [3:0]                   sq_cmt_valid;
    wire [2:0]                   lq_ready_n;
    wire [2:0]                   sq_ready_n;
    wire [LQ_PTR_W-1:0]          win_ptr;
    wire                         sq_drain;
    wire                         lq_empty;
    wire                         sq_empty;
    wire                         sb_empty;

    // faults
    wire [2:0]                   fault_valid;
    wire [3*`NB_TAG_W-1:0]       fault_tag;
    wire [3*`NB_CAUSE_W-1:0]     fault_cause;
    wire [3*`NB_VA_W-1:0]        fault_vaddr;

    // load pipes to load queue
    wire [2*LQ_IDX_W-1:0]        l0_idx;
    wire [2*`NB_SIZE_W-1:0]      l0_size;
    wire [1:0]                   l0_signed;
    wire [2*`NB_OP_W-1:0]        l0_op;
    wire [2*SQ_PTR_W-1:0]        l0_sq_pos;
    wire [1:0]                   l0_pred_valid;
    wire [2*SQ_PTR_W-1:0]        l0_pred_sq;
    wire [1:0]                   rei_valid;
    wire [2*LQ_IDX_W-1:0]        rei_idx;
    wire [2*`NB_TAG_W-1:0]       rei_tag;
    wire [2*`NB_VA_W-1:0]        rei_va;
    wire [2*`NB_SIZE_W-1:0]      rei_size;
    wire [1:0]                   rei_signed;
    wire [2*`NB_OP_W-1:0]        rei_op;
    wire [2*SQ_PTR_W-1:0]        rei_sq_pos;
    wire [1:0]                   rei_accept;
    wire [1:0]                   wr_valid;
    wire [2*LQ_IDX_W-1:0]        wr_idx;
    wire [1:0]                   wr_done;
    wire [1:0]                   wr_fault;
    wire [2*`NB_WAKE_W-1:0]      wr_wake;
    wire [2*SQ_PTR_W-1:0]        wr_wake_id;
    wire [1:0]                   wr_wake_data;
    wire [1:0]                   wr_wake_now;
    wire [2*`NB_VA_W-1:0]        wr_va;
    wire [2*`NB_PA_W-1:0]        wr_pa;
    wire [2*`NB_LINE_W-1:0]      wr_pa_hi;
    wire [1:0]                   wr_split;
    wire [1:0]                   wr_io;
    wire [2*`NB_XLEN-1:0]        wr_value;
    wire [1:0]                   wr_unres;
    wire [2*`NB_SSIT_IDX_W-1:0]  wr_unres_ssit;
    wire [2*EPOCH_W-1:0]         wr_snoop0;
    wire [2*EPOCH_W-1:0]         wr_snoop1;
    wire [2*`NB_BUCKET_W-1:0]    wr_bucket0;
    wire [2*`NB_BUCKET_W-1:0]    wr_bucket1;
    wire [2*EPOCH_W-1:0]         wr_fill;
    wire [2*EPOCH_W-1:0]         wr_rpl;
    wire [1:0]                   wr_wrapped;
    wire [2*SQ_PTR_W-1:0]        wr_bound;
    wire [2*GRAN_SET_W-1:0]  wr_gran0;
    wire [2*GRAN_SET_W-1:0]  wr_gran1;
    wire [1:0]                   wr_gran1_en;

    // load pipes to store queue and store buffer
    wire [1:0]                   srch_valid;
    wire [2*`NB_LINE_W-1:0]      srch_line;
    wire [2*`NB_LINE_BYTES-1:0]  srch_mask;
    wire [2*`NB_LINE_OFF_W-1:0]  srch_off;
    wire [2*SQ_PTR_W-1:0]        srch_sq_pos;
    wire [1:0]                   srch_fwd;
    wire [2*`NB_XLEN-1:0]        srch_data;
    wire [1:0]                   srch_wait;
    wire [2*SQ_PTR_W-1:0]        srch_wait_ptr;
    wire [1:0]                   srch_wait_data;
    wire [1:0]                   srch_unres;
    wire [2*`NB_SSIT_IDX_W-1:0]  srch_unres_ssit;
    wire [2*SQ_PTR_W-1:0]        srch_bound;
    wire [2*SQ_PTR_W-1:0]        pred_ptr;
    wire [1:0]                   pred_pending;
    wire [1:0]                   sbs_valid;
    wire [2*`NB_LINE_W-1:0]      sbs_line;
    wire [2*3-1:0]               sbs_dw;
    wire [2*8*`NB_WIN_BYTES-1:0] sbs_data;
    wire [2*`NB_WIN_BYTES-1:0]   sbs_mask;

    // store queue events and drain
    wire                         sq_res_valid;
    wire [SQ_PTR_W-1:0]          sq_res_ptr;
    wire                         sq_data_valid;
    wire [SQ_IDX_W-1:0]          sq_data_idx;
    wire                         drn_valid;
    wire                         drn_ready;
    wire [`NB_LINE_W-1:0]        drn_line;
    wire [`NB_LINE_OFF_W-1:0]    drn_off;
    wire [`NB_LINE_BYTES-1:0]    drn_mask;
    wire [`NB_XLEN-1:0]          drn_data;
    wire [`NB_DRN_W-1:0]         drn_kind;
    wire                         drn_writes;
    wire                         sq_cm_valid;
    wire [`NB_OP_W-1:0]          sq_cm_op;
    wire [`NB_PA_W-1:0]          sq_cm_pa;
    wire [`NB_SIZE_W-1:0]        sq_cm_size;
    wire [`NB_XLEN-1:0]          sq_cm_data;
    wire                         sq_cm_resolved;
    wire                         sq_cm_data_ok;
    wire                         sq_cm_fault;
    wire                         sq_cm_io;

    // epochs
    wire [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs;
    wire [EPOCH_W-1:0]           fill_epoch;
    wire [EPOCH_W-1:0]           rpl_epoch;
    wire [`NB_BUCKETS-1:0]       snoop_wrap;
    wire                         fill_wrap;
    wire                         rpl_wrap;
    wire                         any_wrap;
    wire                         seq_wrap;
    wire                         drn_fire;
    wire                         lq_any_wrap;

    // check window and replay
    wire [4*SQ_PTR_W-1:0]        win_sq_pos;
    wire [4*SQ_PTR_W-1:0]        win_bound;
    wire [4*GRAN_SET_W-1:0]      win_gran0;
    wire [4*GRAN_SET_W-1:0]      win_gran1;
    wire [3:0]                   win_gran1_en;
    wire [4*GRAN_TAG_W-1:0]      win_tag0;
    wire [4*GRAN_TAG_W-1:0]      win_tag1;
    wire [3:0]                   win_valid;
    wire [3:0]                   win_done;
    wire [3:0]                   win_nocheck;
    wire [3:0]                   win_reord;
    wire [3:0]                   win_unres;
    wire [3:0]                   win_wrapped;
    wire [3:0]                   win_split;
    wire [4*EPOCH_W-1:0]         win_snoop0;
    wire [4*EPOCH_W-1:0]         win_snoop1;
    wire [4*`NB_BUCKET_W-1:0]    win_bucket0;
    wire [4*`NB_BUCKET_W-1:0]    win_bucket1;
    wire [4*EPOCH_W-1:0]         win_fill;
    wire [4*EPOCH_W-1:0]         win_rpl;
    wire [`NB_TAG_W-1:0]         det_tag;
    wire [`NB_PA_W-1:0]          det_pa;
    wire [`NB_LINE_W-1:0]        det_pa_hi;
    wire [`NB_SIZE_W-1:0]        det_size;
    wire                         det_signed;
    wire [SQ_PTR_W-1:0]          det_sq_pos;
    wire [`NB_SSIT_IDX_W-1:0]    det_ssit;
    wire [`NB_SSIT_IDX_W-1:0]    det_unres_ssit;
    wire                         val_rd_en;
    wire [LQ_IDX_W-1:0]          val_rd_idx;
    wire [`NB_XLEN-1:0]          val_rd_data;
    wire                         sbr_valid;
    wire [`NB_LINE_W-1:0]        sbr_line;
    wire [2:0]                   sbr_dw;
    wire [8*`NB_WIN_BYTES-1:0]   sbr_data;
    wire [`NB_WIN_BYTES-1:0]     sbr_mask;
    wire                         train_valid;
    wire [`NB_SSIT_IDX_W-1:0]    train_load_ssit;
    wire [`NB_SSIT_IDX_W-1:0]    train_store_ssit;

    // head operations
    wire                         lq_hd_valid;
    wire [`NB_TAG_W-1:0]         lq_hd_tag;
    wire [`NB_OP_W-1:0]          lq_hd_op;
    wire [`NB_FUNC_W-1:0]        lq_hd_func;
    wire [`NB_SIZE_W-1:0]        lq_hd_size;
    wire                         lq_hd_signed;
    wire                         lq_hd_aq;
    wire                         lq_hd_rl;
    wire [`NB_PA_W-1:0]          lq_hd_pa;
    wire                         lq_hd_io;
    wire                         lq_hd_wait;
    wire                         lq_hd_fault;
    wire                         hop_done;
    wire                         hop_rd_valid;
    wire                         hop_rd_ready;
    wire [`NB_PA_W-1:0]          hop_rd_addr;
    wire [`NB_RKIND_W-1:0]       hop_rd_kind;
    wire                         hop_rd_mshr_valid;
    wire [`NB_MSHR_W-1:0]        hop_rd_mshr;
    wire                         hop_resp_valid;
    wire [`NB_RESP_W-1:0]        hop_resp_code;
    wire [`NB_MSHR_W-1:0]        hop_resp_mshr;
    wire [8*`NB_WIN_BYTES-1:0]   hop_resp_data;
    wire                         hop_late_valid;
    wire [`NB_TAG_W-1:0]         hop_late_tag;
    wire [`NB_XLEN-1:0]          hop_late_data;

    // configuration and counters
    wire                         mode;
    wire [`NB_FILTER_W-1:0]      filter;
    wire                         achk_en;
    wire                         pred_enable;
    wire [31:0]                  pred_clear_period;
    wire                         mode_hold;
    wire [`NB_NUM_CNT*`NB_CNT_INC_W-1:0] cnt_inc;
    wire                         cnt_lq_full;
    wire                         cnt_sq_full;
    wire                         cnt_sb_full;
    wire [2:0]                   cnt_ld_commit;
    wire                         cnt_wait_st;
    wire                         cnt_pred;
    wire                         cnt_l1_retry;
    wire                         cnt_l1_miss;
    wire                         cnt_tlb_miss;
    wire [1:0]                   cnt_fwd_sq;
    wire [1:0]                   cnt_fwd_sb;
    wire                         cnt_replay;
    wire                         cnt_squash_unres;
    wire                         cnt_squash_epoch;
    wire                         cnt_squash_both;
    wire                         cnt_squash_other;
    wire                         cnt_conflict;
    wire                         cnt_replay_unres;
    wire                         cnt_replay_epoch;
    wire [2:0]                   cnt_check_saved;

    // ========================================================================
    // Queue control
    // ========================================================================
    nb_lsu_queue_ctrl #(
        .LQ_DEPTH (LQ_DEPTH),
        .SQ_DEPTH (SQ_DEPTH)
    ) u_queue_ctrl (
        .clk             (clk),
        .rst             (rst),
        .s_alloc_valid   (s_alloc_valid),
        .s_alloc_op      (s_alloc_op),
        .s_alloc_lq_idx  (s_alloc_lq_idx),
        .s_alloc_sq_idx  (s_alloc_sq_idx),
        .s_alloc_lq_free (s_alloc_lq_free),
        .s_alloc_sq_free (s_alloc_sq_free),
        .lq_alloc_valid  (lq_alloc_valid),
        .lq_alloc_idx    (lq_alloc_idx),
        .lq_alloc_sq_pos (lq_alloc_sq_pos),
        .sq_alloc_valid  (sq_alloc_valid),
        .sq_alloc_ptr    (sq_alloc_ptr),
        .s_commit_valid  (s_commit_valid),
        .s_commit_tag    (s_commit_tag),
        .lq_head_tags    (lq_head_tags),
        .lq_head_valid   (lq_head_valid),
        .sq_cmt_tags     (sq_cmt_tags),
        .sq_cmt_valid    (sq_cmt_valid),
        .lq_commit_n     (lq_commit_n),
        .sq_commit_n     (sq_commit_n),
        .flush_valid     (s_flush_valid),
        .lq_flush_keep   (lq_flush_keep),
        .sq_flush_keep   (sq_flush_keep),
        .sq_drain        (sq_drain),
        .lq_head_ptr     (lq_head_ptr),
        .lq_tail_ptr     (lq_tail_ptr),
        .sq_head_ptr     (sq_head_ptr),
        .sq_cmt_ptr      (sq_cmt_ptr),
        .sq_tail_ptr     (sq_tail_ptr),
        .lq_ready_n      (lq_ready_n),
        .sq_ready_n      (sq_ready_n),
        .m_cready_lq     (m_cready_lq),
        .m_cready_sq     (m_cready_sq),
        .head_tag        (s_head_tag),
        .flush_tag       (s_flush_tag),
        .fault_valid     (fault_valid),
        .fault_tag       (fault_tag),
        .fault_cause     (fault_cause),
        .fault_vaddr     (fault_vaddr),
        .m_fault_valid   (m_fault_valid),
        .m_fault_tag     (m_fault_tag),
        .m_fault_cause   (m_fault_cause),
        .m_fault_vaddr   (m_fault_vaddr),
        .mode_hold       (mode_hold),
        .lq_empty        (lq_empty),
        .sq_empty        (sq_empty),
        .cnt_lq_full     (cnt_lq_full),
        .cnt_sq_full     (cnt_sq_full)
    );

    // ========================================================================
    // Store-set predictor
    // ========================================================================
    wire [3:0] alloc_ld;
    wire [3:0] alloc_st;

    genvar slot;
    generate
        for (slot = 0; slot < 4; slot = slot + 1) begin : g_slot_kind
            wire [`NB_OP_W-1:0] slot_op = s_alloc_op[slot*`NB_OP_W +: `NB_OP_W];
            assign alloc_ld[slot] = lq_alloc_valid[slot] &&
                                    ((slot_op == `NB_OP_LOAD) || (slot_op == `NB_OP_LR));
            assign alloc_st[slot] = sq_alloc_valid[slot] &&
                                    ((slot_op == `NB_OP_STORE) || (slot_op == `NB_OP_SC) ||
                                     (slot_op == `NB_OP_AMO));
        end
    endgenerate

    nb_lsu_store_sets #(
        .LQ_DEPTH     (LQ_DEPTH),
        .SQ_DEPTH     (SQ_DEPTH),
        .SSIT_ENTRIES (SSIT_ENTRIES),
        .LFST_ENTRIES (LFST_ENTRIES)
    ) u_store_sets (
        .clk              (clk),
        .rst              (rst),
        .enable           (pred_enable),
        .clear_period     (pred_clear_period),
        .alloc_ld         (alloc_ld),
        .alloc_st         (alloc_st),
        .alloc_pc         (s_alloc_pc),
        .alloc_lq_idx     (lq_alloc_idx),
        .alloc_sq_ptr     (sq_alloc_ptr),
        .alloc_ssit       (alloc_ssit),
        .pred_valid       (pred_valid),
        .pred_lq_idx      (pred_lq_idx),
        .pred_sq_ptr      (pred_sq_ptr),
        .res_valid        (sq_res_valid),
        .res_ptr          (sq_res_ptr),
        .flush_valid      (s_flush_valid),
        .train_valid      (train_valid),
        .train_load_ssit  (train_load_ssit),
        .train_store_ssit (train_store_ssit),
        .cnt_conflict     (cnt_conflict)
    );

    // ========================================================================
    // Load pipes
    // ========================================================================
    nb_lsu_load_pipe #(
        .LQ_DEPTH  (LQ_DEPTH),
        .SQ_DEPTH  (SQ_DEPTH),
        .EPOCH_W   (EPOCH_W),
        .GRAN_SET_W(GRAN_SET_W)
    ) u_load_pipe0 (
        .clk              (clk),
        .rst              (rst),
        .s_ld_valid       (s_ld0_valid),
        .s_ld_ready       (s_ld0_ready),
        .s_ld_tag         (s_ld0_tag),
        .s_ld_lq_idx      (s_ld0_lq_idx),
        .s_ld_base        (s_ld0_base),
        .s_ld_offset      (s_ld0_offset),
        .m_ld_wake_valid  (m_ld0_wake_valid),
        .m_ld_wake_tag    (m_ld0_wake_tag),
        .m_ld_wb_valid    (m_ld0_wb_valid),
        .m_ld_wb_tag      (m_ld0_wb_tag),
        .m_ld_wb_data     (m_ld0_wb_data),
        .m_ld_wb_fault    (m_ld0_wb_fault),
        .m_ld_cancel      (m_ld0_cancel),
        .m_tlb_req_valid  (m_tlb0_req_valid),
        .m_tlb_req_vaddr  (m_tlb0_req_vaddr),
        .m_tlb_req_store  (m_tlb0_req_store),
        .m_tlb_resp_hit   (m_tlb0_resp_hit),
        .m_tlb_resp_paddr (m_tlb0_resp_paddr),
        .m_tlb_resp_fault (m_tlb0_resp_fault),
        .m_tlb_resp_io    (m_tlb0_resp_io),
        .m_l1_req_valid   (m_l1ld0_req_valid),
        .m_l1_req_offset  (m_l1ld0_req_offset),
        .m_l1_req_size    (m_l1ld0_req_size),
        .m_l1_tag_ppn     (m_l1ld0_tag_ppn),
        .m_l1_tag_kill    (m_l1ld0_tag_kill),
        .m_l1_resp_valid  (m_l1ld0_resp_valid),
        .m_l1_resp_code   (m_l1ld0_resp_code),
        .m_l1_resp_mshr   (m_l1ld0_resp_mshr),
        .m_l1_resp_data   (m_l1ld0_resp_data),
        .flush_valid      (s_flush_valid),
        .flush_tag        (s_flush_tag),
        .head_tag         (s_head_tag),
        .l0_idx           (l0_idx[0 +: LQ_IDX_W]),
        .l0_size          (l0_size[0 +: `NB_SIZE_W]),
        .l0_signed        (l0_signed[0]),
        .l0_op            (l0_op[0 +: `NB_OP_W]),
        .l0_sq_pos        (l0_sq_pos[0 +: SQ_PTR_W]),
        .l0_pred_valid    (l0_pred_valid[0]),
        .l0_pred_sq       (l0_pred_sq[0 +: SQ_PTR_W]),
        .rei_valid        (rei_valid[0]),
        .rei_idx          (rei_idx[0 +: LQ_IDX_W]),
        .rei_tag          (rei_tag[0 +: `NB_TAG_W]),
        .rei_va           (rei_va[0 +: `NB_VA_W]),
        .rei_size         (rei_size[0 +: `NB_SIZE_W]),
        .rei_signed       (rei_signed[0]),
        .rei_op           (rei_op[0 +: `NB_OP_W]),
        .rei_sq_pos       (rei_sq_pos[0 +: SQ_PTR_W]),
        .rei_accept       (rei_accept[0]),
        .srch_valid       (srch_valid[0]),
        .srch_line        (srch_line[0 +: `NB_LINE_W]),
        .srch_mask        (srch_mask[0 +: `NB_LINE_BYTES]),
        .srch_off         (srch_off[0 +: `NB_LINE_OFF_W]),
        .srch_sq_pos      (srch_sq_pos[0 +: SQ_PTR_W]),
        .srch_fwd         (srch_fwd[0]),
        .srch_data        (srch_data[0 +: `NB_XLEN]),
        .srch_wait        (srch_wait[0]),
        .srch_wait_ptr    (srch_wait_ptr[0 +: SQ_PTR_W]),
        .srch_wait_data   (srch_wait_data[0]),
        .srch_unres       (srch_unres[0]),
        .srch_unres_ssit  (srch_unres_ssit[0 +: `NB_SSIT_IDX_W]),
        .srch_bound       (srch_bound[0 +: SQ_PTR_W]),
        .pred_ptr         (pred_ptr[0 +: SQ_PTR_W]),
        .pred_pending     (pred_pending[0]),
        .sbs_valid        (sbs_valid[0]),
        .sbs_line         (sbs_line[0 +: `NB_LINE_W]),
        .sbs_dw           (sbs_dw[0 +: 3]),
        .sbs_data         (sbs_data[0 +: 8*`NB_WIN_BYTES]),
        .sbs_mask         (sbs_mask[0 +: `NB_WIN_BYTES]),
        .snoop_epochs     (snoop_epochs),
        .fill_epoch       (fill_epoch),
        .rpl_epoch        (rpl_epoch),
        .snoop_wrap       (snoop_wrap),
        .fill_wrap        (fill_wrap),
        .rpl_wrap         (rpl_wrap),
        .seq_wrap         (seq_wrap),
        .walk_done        (m_tlb_walk_done),
        .sq_head_ptr      (sq_head_ptr),
        .sq_data_valid    (sq_data_valid),
        .sq_data_idx      (sq_data_idx),
        .wr_valid         (wr_valid[0]),
        .wr_idx           (wr_idx[0 +: LQ_IDX_W]),
        .wr_done          (wr_done[0]),
        .wr_fault         (wr_fault[0]),
        .wr_wake          (wr_wake[0 +: `NB_WAKE_W]),
        .wr_wake_id       (wr_wake_id[0 +: SQ_PTR_W]),
        .wr_wake_data     (wr_wake_data[0]),
        .wr_wake_now      (wr_wake_now[0]),
        .wr_va            (wr_va[0 +: `NB_VA_W]),
        .wr_pa            (wr_pa[0 +: `NB_PA_W]),
        .wr_pa_hi         (wr_pa_hi[0 +: `NB_LINE_W]),
        .wr_split         (wr_split[0]),
        .wr_io            (wr_io[0]),
        .wr_value         (wr_value[0 +: `NB_XLEN]),
        .wr_unres         (wr_unres[0]),
        .wr_unres_ssit    (wr_unres_ssit[0 +: `NB_SSIT_IDX_W]),
        .wr_snoop0        (wr_snoop0[0 +: EPOCH_W]),
        .wr_snoop1        (wr_snoop1[0 +: EPOCH_W]),
        .wr_bucket0       (wr_bucket0[0 +: `NB_BUCKET_W]),
        .wr_bucket1       (wr_bucket1[0 +: `NB_BUCKET_W]),
        .wr_fill          (wr_fill[0 +: EPOCH_W]),
        .wr_rpl           (wr_rpl[0 +: EPOCH_W]),
        .wr_wrapped       (wr_wrapped[0]),
        .wr_bound         (wr_bound[0 +: SQ_PTR_W]),
        .wr_gran0         (wr_gran0[0 +: GRAN_SET_W]),
        .wr_gran1         (wr_gran1[0 +: GRAN_SET_W]),
        .wr_gran1_en      (wr_gran1_en[0]),
        .fault_valid      (fault_valid[0]),
        .fault_tag        (fault_tag[0 +: `NB_TAG_W]),
        .fault_cause      (fault_cause[0 +: `NB_CAUSE_W]),
        .fault_vaddr      (fault_vaddr[0 +: `NB_VA_W]),
        .cnt_fwd_sq       (cnt_fwd_sq[0]),
        .cnt_fwd_sb       (cnt_fwd_sb[0])
    );

    nb_lsu_load_pipe #(
        .LQ_DEPTH  (LQ_DEPTH),
        .SQ_DEPTH  (SQ_DEPTH),
        .EPOCH_W   (EPOCH_W),
        .GRAN_SET_W(GRAN_SET_W)
    ) u_load_pipe1 (
        .clk              (clk),
        .rst              (rst),
        .s_ld_valid       (s_ld1_valid),
        .s_ld_ready       (s_ld1_ready),
        .s_ld_tag         (s_ld1_tag),
        .s_ld_lq_idx      (s_ld1_lq_idx),
        .s_ld_base        (s_ld1_base),
        .s_ld_offset      (s_ld1_offset),
        .m_ld_wake_valid  (m_ld1_wake_valid),
        .m_ld_wake_tag    (m_ld1_wake_tag),
        .m_ld_wb_valid    (m_ld1_wb_valid),
        .m_ld_wb_tag      (m_ld1_wb_tag),
        .m_ld_wb_data     (m_ld1_wb_data),
        .m_ld_wb_fault    (m_ld1_wb_fault),
        .m_ld_cancel      (m_ld1_cancel),
        .m_tlb_req_valid  (m_tlb1_req_valid),
        .m_tlb_req_vaddr  (m_tlb1_req_vaddr),
        .m_tlb_req_store  (m_tlb1_req_store),
        .m_tlb_resp_hit   (m_tlb1_resp_hit),
        .m_tlb_resp_paddr (m_tlb1_resp_paddr),
        .m_tlb_resp_fault (m_tlb1_resp_fault),
        .m_tlb_resp_io    (m_tlb1_resp_io),
        .m_l1_req_valid   (m_l1ld1_req_valid),
        .m_l1_req_offset  (m_l1ld1_req_offset),
        .m_l1_req_size    (m_l1ld1_req_size),
        .m_l1_tag_ppn     (m_l1ld1_tag_ppn),
        .m_l1_tag_kill    (m_l1ld1_tag_kill),
        .m_l1_resp_valid  (m_l1ld1_resp_valid),
        .m_l1_resp_code   (m_l1ld1_resp_code),
        .m_l1_resp_mshr   (m_l1ld1_resp_mshr),
        .m_l1_resp_data   (m_l1ld1_resp_data),
        .flush_valid      (s_flush_valid),
        .flush_tag        (s_flush_tag),
        .head_tag         (s_head_tag),
        .l0_idx           (l0_idx[LQ_IDX_W +: LQ_IDX_W]),
        .l0_size          (l0_size[`NB_SIZE_W +: `NB_SIZE_W]),
        .l0_signed        (l0_signed[1]),
        .l0_op            (l0_op[`NB_OP_W +: `NB_OP_W]),
        .l0_sq_pos        (l0_sq_pos[SQ_PTR_W +: SQ_PTR_W]),
        .l0_pred_valid    (l0_pred_valid[1]),
        .l0_pred_sq       (l0_pred_sq[SQ_PTR_W +: SQ_PTR_W]),
        .rei_valid        (rei_valid[1]),
        .rei_idx          (rei_idx[LQ_IDX_W +: LQ_IDX_W]),
        .rei_tag          (rei_tag[`NB_TAG_W +: `NB_TAG_W]),
        .rei_va           (rei_va[`NB_VA_W +: `NB_VA_W]),
        .rei_size         (rei_size[`NB_SIZE_W +: `NB_SIZE_W]),
        .rei_signed       (rei_signed[1]),
        .rei_op           (rei_op[`NB_OP_W +: `NB_OP_W]),
        .rei_sq_pos       (rei_sq_pos[SQ_PTR_W +: SQ_PTR_W]),
        .rei_accept       (rei_accept[1]),
        .srch_valid       (srch_valid[1]),
        .srch_line        (srch_line[`NB_LINE_W +: `NB_LINE_W]),
        .srch_mask        (srch_mask[`NB_LINE_BYTES +: `NB_LINE_BYTES]),
        .srch_off         (srch_off[`NB_LINE_OFF_W +: `NB_LINE_OFF_W]),
        .srch_sq_pos      (srch_sq_pos[SQ_PTR_W +: SQ_PTR_W]),
        .srch_fwd         (srch_fwd[1]),
        .srch_data        (srch_data[`NB_XLEN +: `NB_XLEN]),
        .srch_wait        (srch_wait[1]),
        .srch_wait_ptr    (srch_wait_ptr[SQ_PTR_W +: SQ_PTR_W]),
        .srch_wait_data   (srch_wait_data[1]),
        .srch_unres       (srch_unres[1]),
        .srch_unres_ssit  (srch_unres_ssit[`NB_SSIT_IDX_W +: `NB_SSIT_IDX_W]),
        .srch_bound       (srch_bound[SQ_PTR_W +: SQ_PTR_W]),
        .pred_ptr         (pred_ptr[SQ_PTR_W +: SQ_PTR_W]),
        .pred_pending     (pred_pending[1]),
        .sbs_valid        (sbs_valid[1]),
        .sbs_line         (sbs_line[`NB_LINE_W +: `NB_LINE_W]),
        .sbs_dw           (sbs_dw[3 +: 3]),
        .sbs_data         (sbs_data[8*`NB_WIN_BYTES +: 8*`NB_WIN_BYTES]),
        .sbs_mask         (sbs_mask[`NB_WIN_BYTES +: `NB_WIN_BYTES]),
        .snoop_epochs     (snoop_epochs),
        .fill_epoch       (fill_epoch),
        .rpl_epoch        (rpl_epoch),
        .snoop_wrap       (snoop_wrap),
        .fill_wrap        (fill_wrap),
        .rpl_wrap         (rpl_wrap),
        .seq_wrap         (seq_wrap),
        .walk_done        (m_tlb_walk_done),
        .sq_head_ptr      (sq_head_ptr),
        .sq_data_valid    (sq_data_valid),
        .sq_data_idx      (sq_data_idx),
        .wr_valid         (wr_valid[1]),
        .wr_idx           (wr_idx[LQ_IDX_W +: LQ_IDX_W]),
        .wr_done          (wr_done[1]),
        .wr_fault         (wr_fault[1]),
        .wr_wake          (wr_wake[`NB_WAKE_W +: `NB_WAKE_W]),
        .wr_wake_id       (wr_wake_id[SQ_PTR_W +: SQ_PTR_W]),
        .wr_wake_data     (wr_wake_data[1]),
        .wr_wake_now      (wr_wake_now[1]),
        .wr_va            (wr_va[`NB_VA_W +: `NB_VA_W]),
        .wr_pa            (wr_pa[`NB_PA_W +: `NB_PA_W]),
        .wr_pa_hi         (wr_pa_hi[`NB_LINE_W +: `NB_LINE_W]),
        .wr_split         (wr_split[1]),
        .wr_io            (wr_io[1]),
        .wr_value         (wr_value[`NB_XLEN +: `NB_XLEN]),
        .wr_unres         (wr_unres[1]),
        .wr_unres_ssit    (wr_unres_ssit[`NB_SSIT_IDX_W +: `NB_SSIT_IDX_W]),
        .wr_snoop0        (wr_snoop0[EPOCH_W +: EPOCH_W]),
        .wr_snoop1        (wr_snoop1[EPOCH_W +: EPOCH_W]),
        .wr_bucket0       (wr_bucket0[`NB_BUCKET_W +: `NB_BUCKET_W]),
        .wr_bucket1       (wr_bucket1[`NB_BUCKET_W +: `NB_BUCKET_W]),
        .wr_fill          (wr_fill[EPOCH_W +: EPOCH_W]),
        .wr_rpl           (wr_rpl[EPOCH_W +: EPOCH_W]),
        .wr_wrapped       (wr_wrapped[1]),
        .wr_bound         (wr_bound[SQ_PTR_W +: SQ_PTR_W]),
        .wr_gran0         (wr_gran0[GRAN_SET_W +: GRAN_SET_W]),
        .wr_gran1         (wr_gran1[GRAN_SET_W +: GRAN_SET_W]),
        .wr_gran1_en      (wr_gran1_en[1]),
        .fault_valid      (fault_valid[1]),
        .fault_tag        (fault_tag[`NB_TAG_W +: `NB_TAG_W]),
        .fault_cause      (fault_cause[`NB_CAUSE_W +: `NB_CAUSE_W]),
        .fault_vaddr      (fault_vaddr[`NB_VA_W +: `NB_VA_W]),
        .cnt_fwd_sq       (cnt_fwd_sq[1]),
        .cnt_fwd_sb       (cnt_fwd_sb[1])
    );

    // ========================================================================
    // Load queue
    // ========================================================================
    nb_lsu_load_queue #(
        .LQ_DEPTH  (LQ_DEPTH),
        .SQ_DEPTH  (SQ_DEPTH),
        .EPOCH_W   (EPOCH_W),
        .GRAN_SET_W(GRAN_SET_W)
    ) u_load_queue (
        .clk            (clk),
        .rst            (rst),
        .alloc_valid    (lq_alloc_valid),
        .alloc_idx      (lq_alloc_idx),
        .alloc_sq_pos   (lq_alloc_sq_pos),
        .alloc_tag      (s_alloc_tag),
        .alloc_op       (s_alloc_op),
        .alloc_func     (s_alloc_func),
        .alloc_size     (s_alloc_size),
        .alloc_signed   (s_alloc_signed),
        .alloc_aq       (s_alloc_aq),
        .alloc_rl       (s_alloc_rl),
        .alloc_ssit     (alloc_ssit),
        .pred_valid     (pred_valid),
        .pred_lq_idx    (pred_lq_idx),
        .pred_sq_ptr    (pred_sq_ptr),
        .head_ptr       (lq_head_ptr),
        .tail_ptr       (lq_tail_ptr),
        .commit_n       (lq_commit_n),
        .sq_head_ptr    (sq_head_ptr),
        .head_tag       (s_head_tag),
        .flush_valid    (s_flush_valid),
        .flush_tag      (s_flush_tag),
        .flush_keep     (lq_flush_keep),
        .head_tags      (lq_head_tags),
        .head_valid     (lq_head_valid),
        .chk_ptr        (win_ptr),
        // The replay unit counts commit-ready loads from its own check
        // pointer, which trails the window pointer given here.
        /* verilator lint_off PINCONNECTEMPTY */
        .ready_n        (),
        /* verilator lint_on PINCONNECTEMPTY */
        .l0_idx         (l0_idx),
        .l0_size        (l0_size),
        .l0_signed      (l0_signed),
        .l0_op          (l0_op),
        .l0_sq_pos      (l0_sq_pos),
        .l0_pred_valid  (l0_pred_valid),
        .l0_pred_sq     (l0_pred_sq),
        .rei_valid      (rei_valid),
        .rei_idx        (rei_idx),
        .rei_tag        (rei_tag),
        .rei_va         (rei_va),
        .rei_size       (rei_size),
        .rei_signed     (rei_signed),
        .rei_op         (rei_op),
        .rei_sq_pos     (rei_sq_pos),
        .rei_accept     (rei_accept),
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
        .ev_fill_valid  (s_l1ev_fill_valid),
        .ev_fill_mshr   (s_l1ev_fill_mshr),
        .walk_done      (m_tlb_walk_done),
        .sq_res_valid   (sq_res_valid),
        .sq_res_ptr     (sq_res_ptr),
        .sq_data_valid  (sq_data_valid),
        .sq_data_idx    (sq_data_idx),
        .any_wrap       (lq_any_wrap),
        .win_valid      (win_valid),
        .win_done       (win_done),
        .win_nocheck    (win_nocheck),
        .win_reord      (win_reord),
        .win_unres      (win_unres),
        .win_wrapped    (win_wrapped),
        .win_split      (win_split),
        .win_snoop0     (win_snoop0),
        .win_snoop1     (win_snoop1),
        .win_bucket0    (win_bucket0),
        .win_bucket1    (win_bucket1),
        .win_fill       (win_fill),
        .win_rpl        (win_rpl),
        .win_sq_pos     (win_sq_pos),
        .win_bound      (win_bound),
        .win_gran0      (win_gran0),
        .win_gran1      (win_gran1),
        .win_gran1_en   (win_gran1_en),
        .win_tag0       (win_tag0),
        .win_tag1       (win_tag1),
        .det_tag        (det_tag),
        .det_pa         (det_pa),
        .det_pa_hi      (det_pa_hi),
        .det_size       (det_size),
        .det_signed     (det_signed),
        .det_sq_pos     (det_sq_pos),
        .det_ssit       (det_ssit),
        .det_unres_ssit (det_unres_ssit),
        .val_rd_en      (val_rd_en),
        .val_rd_idx     (val_rd_idx),
        .val_rd_data    (val_rd_data),
        .hd_valid       (lq_hd_valid),
        .hd_tag         (lq_hd_tag),
        .hd_op          (lq_hd_op),
        .hd_func        (lq_hd_func),
        .hd_size        (lq_hd_size),
        .hd_signed      (lq_hd_signed),
        .hd_aq          (lq_hd_aq),
        .hd_rl          (lq_hd_rl),
        .hd_pa          (lq_hd_pa),
        .hd_io          (lq_hd_io),
        .hd_wait        (lq_hd_wait),
        .hd_fault       (lq_hd_fault),
        .hop_done       (hop_done),
        .cnt_ld_commit  (cnt_ld_commit),
        .cnt_wait_st    (cnt_wait_st),
        .cnt_pred       (cnt_pred),
        .cnt_l1_retry   (cnt_l1_retry),
        .cnt_l1_miss    (cnt_l1_miss),
        .cnt_tlb_miss   (cnt_tlb_miss)
    );

    // ========================================================================
    // Store queue
    // ========================================================================
    nb_lsu_store_queue #(
        .SQ_DEPTH (SQ_DEPTH)
    ) u_store_queue (
        .clk              (clk),
        .rst              (rst),
        .s_sta_valid      (s_sta_valid),
        .s_sta_ready      (s_sta_ready),
        .s_sta_tag        (s_sta_tag),
        .s_sta_sq_idx     (s_sta_sq_idx),
        .s_sta_base       (s_sta_base),
        .s_sta_offset     (s_sta_offset),
        .s_std_valid      (s_std_valid),
        .s_std_ready      (s_std_ready),
        .s_std_sq_idx     (s_std_sq_idx),
        .s_std_data       (s_std_data),
        .m_tlb_req_valid  (m_tlb2_req_valid),
        .m_tlb_req_vaddr  (m_tlb2_req_vaddr),
        .m_tlb_req_store  (m_tlb2_req_store),
        .m_tlb_resp_hit   (m_tlb2_resp_hit),
        .m_tlb_resp_paddr (m_tlb2_resp_paddr),
        .m_tlb_resp_fault (m_tlb2_resp_fault),
        .m_tlb_resp_io    (m_tlb2_resp_io),
        .walk_done        (m_tlb_walk_done),
        .alloc_valid      (sq_alloc_valid),
        .alloc_ptr        (sq_alloc_ptr),
        .alloc_tag        (s_alloc_tag),
        .alloc_op         (s_alloc_op),
        .alloc_size       (s_alloc_size),
        .alloc_ssit       (alloc_ssit),
        .head_ptr         (sq_head_ptr),
        .cmt_ptr          (sq_cmt_ptr),
        .tail_ptr         (sq_tail_ptr),
        .commit_n         (sq_commit_n),
        .head_tag         (s_head_tag),
        .flush_valid      (s_flush_valid),
        .flush_tag        (s_flush_tag),
        .flush_keep       (sq_flush_keep),
        .cmt_tags         (sq_cmt_tags),
        .cmt_valid        (sq_cmt_valid),
        .ready_n          (sq_ready_n),
        .srch_valid       (srch_valid),
        .srch_line        (srch_line),
        .srch_mask        (srch_mask),
        .srch_off         (srch_off),
        .srch_sq_pos      (srch_sq_pos),
        .srch_fwd         (srch_fwd),
        .srch_data        (srch_data),
        .srch_wait        (srch_wait),
        .srch_wait_ptr    (srch_wait_ptr),
        .srch_wait_data   (srch_wait_data),
        .srch_unres       (srch_unres),
        .srch_unres_ssit  (srch_unres_ssit),
        .srch_bound       (srch_bound),
        .pred_ptr         (pred_ptr),
        .pred_pending     (pred_pending),
        .res_valid        (sq_res_valid),
        .res_ptr          (sq_res_ptr),
        .data_valid       (sq_data_valid),
        .data_idx         (sq_data_idx),
        .fault_valid      (fault_valid[2]),
        .fault_tag        (fault_tag[2*`NB_TAG_W +: `NB_TAG_W]),
        .fault_cause      (fault_cause[2*`NB_CAUSE_W +: `NB_CAUSE_W]),
        .fault_vaddr      (fault_vaddr[2*`NB_VA_W +: `NB_VA_W]),
        .drn_valid        (drn_valid),
        .drn_ready        (drn_ready),
        .drn_line         (drn_line),
        .drn_off          (drn_off),
        .drn_mask         (drn_mask),
        .drn_data         (drn_data),
        .drn_kind         (drn_kind),
        .drn_writes       (drn_writes),
        .drain            (sq_drain),
        .cm_valid         (sq_cm_valid),
        .cm_op            (sq_cm_op),
        .cm_pa            (sq_cm_pa),
        .cm_size          (sq_cm_size),
        .cm_data          (sq_cm_data),
        .cm_resolved      (sq_cm_resolved),
        .cm_data_ok       (sq_cm_data_ok),
        .cm_fault         (sq_cm_fault),
        .cm_io            (sq_cm_io)
    );

    // ========================================================================
    // Replay and compare
    // ========================================================================
    // A store pass is accepted by the store buffer
    assign drn_fire = drn_valid && drn_ready;

    // A sequence wrap clears the granule table, so loads in flight are marked
    // as for an epoch wrap and take the unresolved replay
    assign lq_any_wrap = any_wrap || seq_wrap;

    nb_lsu_replay #(
        .LQ_DEPTH  (LQ_DEPTH),
        .SQ_DEPTH  (SQ_DEPTH),
        .EPOCH_W   (EPOCH_W),
        .SEQ_W     (SEQ_W),
        .GRAN_SET_W(GRAN_SET_W)
    ) u_replay (
        .clk                 (clk),
        .rst                 (rst),
        .filter              (filter),
        .achk_en             (achk_en),
        .s_ev_inv_valid      (s_l1ev_inv_valid),
        .s_ev_inv_line       (s_l1ev_inv_line),
        .s_ev_fill_valid     (s_l1ev_fill_valid),
        .s_ev_fill_mshr      (s_l1ev_fill_mshr),
        .snoop_epochs        (snoop_epochs),
        .fill_epoch          (fill_epoch),
        .rpl_epoch           (rpl_epoch),
        .snoop_wrap          (snoop_wrap),
        .fill_wrap           (fill_wrap),
        .rpl_wrap            (rpl_wrap),
        .any_wrap            (any_wrap),
        .drain               (sq_drain),
        .drn_fire            (drn_fire),
        .drn_writes          (drn_writes),
        .drn_line            (drn_line),
        .drn_mask            (drn_mask),
        .seq_wrap            (seq_wrap),
        .lq_head_ptr         (lq_head_ptr),
        .lq_tail_ptr         (lq_tail_ptr),
        .sq_head_ptr         (sq_head_ptr),
        .head_tag            (s_head_tag),
        .commit_n            (lq_commit_n),
        .flush_valid         (s_flush_valid),
        .flush_tag           (s_flush_tag),
        // The load queue reads its window at win_ptr, and rpl_ptr is kept for
        // the testbench and the bound checkers.
        /* verilator lint_off PINCONNECTEMPTY */
        .rpl_ptr             (),
        /* verilator lint_on PINCONNECTEMPTY */
        .win_ptr             (win_ptr),
        .ready_n             (lq_ready_n),
        .win_valid           (win_valid),
        .win_done            (win_done),
        .win_nocheck         (win_nocheck),
        .win_reord           (win_reord),
        .win_unres           (win_unres),
        .win_wrapped         (win_wrapped),
        .win_split           (win_split),
        .win_snoop0          (win_snoop0),
        .win_snoop1          (win_snoop1),
        .win_bucket0         (win_bucket0),
        .win_bucket1         (win_bucket1),
        .win_fill            (win_fill),
        .win_rpl             (win_rpl),
        .win_sq_pos          (win_sq_pos),
        .win_bound           (win_bound),
        .win_gran0           (win_gran0),
        .win_gran1           (win_gran1),
        .win_gran1_en        (win_gran1_en),
        .win_tag0            (win_tag0),
        .win_tag1            (win_tag1),
        .det_tag             (det_tag),
        .det_pa              (det_pa),
        .det_pa_hi           (det_pa_hi),
        .det_size            (det_size),
        .det_signed          (det_signed),
        .det_sq_pos          (det_sq_pos),
        .det_ssit            (det_ssit),
        .det_unres_ssit      (det_unres_ssit),
        .val_rd_en           (val_rd_en),
        .val_rd_idx          (val_rd_idx),
        .val_rd_data         (val_rd_data),
        .sbr_valid           (sbr_valid),
        .sbr_line            (sbr_line),
        .sbr_dw              (sbr_dw),
        .sbr_data            (sbr_data),
        .sbr_mask            (sbr_mask),
        .m_rp_req_valid      (m_l1rp_req_valid),
        .m_rp_req_addr       (m_l1rp_req_addr),
        .m_rp_req_kind       (m_l1rp_req_kind),
        .m_rp_req_mshr_valid (m_l1rp_req_mshr_valid),
        .m_rp_req_mshr       (m_l1rp_req_mshr),
        .m_rp_resp_valid     (m_l1rp_resp_valid),
        .m_rp_resp_code      (m_l1rp_resp_code),
        .m_rp_resp_mshr      (m_l1rp_resp_mshr),
        .m_rp_resp_data      (m_l1rp_resp_data),
        .hop_rd_valid        (hop_rd_valid),
        .hop_rd_ready        (hop_rd_ready),
        .hop_rd_addr         (hop_rd_addr),
        .hop_rd_kind         (hop_rd_kind),
        .hop_rd_mshr_valid   (hop_rd_mshr_valid),
        .hop_rd_mshr         (hop_rd_mshr),
        .hop_resp_valid      (hop_resp_valid),
        .hop_resp_code       (hop_resp_code),
        .hop_resp_mshr       (hop_resp_mshr),
        .hop_resp_data       (hop_resp_data),
        .hop_late_valid      (hop_late_valid),
        .hop_late_tag        (hop_late_tag),
        .hop_late_data       (hop_late_data),
        .m_late_valid        (m_late_valid),
        .m_late_tag          (m_late_tag),
        .m_late_data         (m_late_data),
        .m_squash_valid      (m_squash_valid),
        .m_squash_tag        (m_squash_tag),
        .train_valid         (train_valid),
        .train_load_ssit     (train_load_ssit),
        .train_store_ssit    (train_store_ssit),
        .cnt_replay          (cnt_replay),
        .cnt_squash_unres    (cnt_squash_unres),
        .cnt_squash_epoch    (cnt_squash_epoch),
        .cnt_squash_both     (cnt_squash_both),
        .cnt_squash_other    (cnt_squash_other),
        .cnt_replay_unres    (cnt_replay_unres),
        .cnt_replay_epoch    (cnt_replay_epoch),
        .cnt_check_saved     (cnt_check_saved)
    );

    // ========================================================================
    // Committed store buffer
    // ========================================================================
    nb_lsu_store_buffer #(
        .SB_ENTRIES (SB_ENTRIES)
    ) u_store_buffer (
        .clk               (clk),
        .rst               (rst),
        .mode              (mode),
        .drn_valid         (drn_valid),
        .drn_ready         (drn_ready),
        .drn_line          (drn_line),
        .drn_off           (drn_off),
        .drn_mask          (drn_mask),
        .drn_data          (drn_data),
        .drn_kind          (drn_kind),
        .m_wr_req_valid    (m_l1wr_req_valid),
        .m_wr_req_line     (m_l1wr_req_line),
        .m_wr_req_data     (m_l1wr_req_data),
        .m_wr_req_mask     (m_l1wr_req_mask),
        .m_wr_req_ordered  (m_l1wr_req_ordered),
        .m_wr_req_unlock   (m_l1wr_req_unlock),
        .m_wr_req_uncached (m_l1wr_req_uncached),
        .m_wr_resp_valid   (m_l1wr_resp_valid),
        .m_wr_resp_code    (m_l1wr_resp_code),
        .m_wr_resp_mshr    (m_l1wr_resp_mshr),
        .ev_inv_valid      (s_l1ev_inv_valid),
        .ev_inv_line       (s_l1ev_inv_line),
        .ev_fill_valid     (s_l1ev_fill_valid),
        .ev_fill_mshr      (s_l1ev_fill_mshr),
        .lds_valid         (sbs_valid),
        .lds_line          (sbs_line),
        .lds_dw            (sbs_dw),
        .lds_data          (sbs_data),
        .lds_mask          (sbs_mask),
        .rps_valid         (sbr_valid),
        .rps_line          (sbr_line),
        .rps_dw            (sbr_dw),
        .rps_data          (sbr_data),
        .rps_mask          (sbr_mask),
        .head_tag          (s_head_tag),
        .lq_hd_valid       (lq_hd_valid),
        .lq_hd_tag         (lq_hd_tag),
        .lq_hd_op          (lq_hd_op),
        .lq_hd_func        (lq_hd_func),
        .lq_hd_size        (lq_hd_size),
        .lq_hd_signed      (lq_hd_signed),
        .lq_hd_aq          (lq_hd_aq),
        .lq_hd_rl          (lq_hd_rl),
        .lq_hd_pa          (lq_hd_pa),
        .lq_hd_io          (lq_hd_io),
        .lq_hd_wait        (lq_hd_wait),
        .lq_hd_fault       (lq_hd_fault),
        .sq_cm_valid       (sq_cm_valid),
        .sq_cm_op          (sq_cm_op),
        .sq_cm_pa          (sq_cm_pa),
        .sq_cm_size        (sq_cm_size),
        .sq_cm_data        (sq_cm_data),
        .sq_cm_resolved    (sq_cm_resolved),
        .sq_cm_data_ok     (sq_cm_data_ok),
        .sq_cm_fault       (sq_cm_fault),
        .sq_cm_io          (sq_cm_io),
        .sq_drained        (sq_head_ptr == sq_cmt_ptr),
        .hop_done          (hop_done),
        .hop_rd_valid      (hop_rd_valid),
        .hop_rd_ready      (hop_rd_ready),
        .hop_rd_addr       (hop_rd_addr),
        .hop_rd_kind       (hop_rd_kind),
        .hop_rd_mshr_valid (hop_rd_mshr_valid),
        .hop_rd_mshr       (hop_rd_mshr),
        .hop_resp_valid    (hop_resp_valid),
        .hop_resp_code     (hop_resp_code),
        .hop_resp_mshr     (hop_resp_mshr),
        .hop_resp_data     (hop_resp_data),
        .hop_late_valid    (hop_late_valid),
        .hop_late_tag      (hop_late_tag),
        .hop_late_data     (hop_late_data),
        .empty             (sb_empty),
        .cnt_sb_full       (cnt_sb_full)
    );

    // ========================================================================
    // Registers and counters
    // ========================================================================
    nb_lsu_regs u_regs (
        .clk               (clk),
        .rst               (rst),
        .s_apb_psel        (s_apb_psel),
        .s_apb_penable     (s_apb_penable),
        .s_apb_pwrite      (s_apb_pwrite),
        .s_apb_paddr       (s_apb_paddr),
        .s_apb_pwdata      (s_apb_pwdata),
        .s_apb_prdata      (s_apb_prdata),
        .s_apb_pready      (s_apb_pready),
        .s_apb_pslverr     (s_apb_pslverr),
        .mode              (mode),
        .filter            (filter),
        .achk_en           (achk_en),
        .pred_enable       (pred_enable),
        .pred_clear_period (pred_clear_period),
        .mode_hold         (mode_hold),
        .lq_empty          (lq_empty),
        .sq_empty          (sq_empty),
        .sb_empty          (sb_empty),
        .cnt_inc           (cnt_inc)
    );

    // counter increments
    assign cnt_inc[`NB_CNT_LD_COMMIT*`NB_CNT_INC_W +: `NB_CNT_INC_W]      = cnt_ld_commit;
    assign cnt_inc[`NB_CNT_REPLAY*`NB_CNT_INC_W +: `NB_CNT_INC_W]         = {2'b00, cnt_replay};
    assign cnt_inc[`NB_CNT_SQUASH_UNRES*`NB_CNT_INC_W +: `NB_CNT_INC_W]   = {2'b00, cnt_squash_unres};
    assign cnt_inc[`NB_CNT_SQUASH_EPOCH*`NB_CNT_INC_W +: `NB_CNT_INC_W]   = {2'b00, cnt_squash_epoch};
    assign cnt_inc[`NB_CNT_SQUASH_BOTH*`NB_CNT_INC_W +: `NB_CNT_INC_W]    = {2'b00, cnt_squash_both};
    assign cnt_inc[`NB_CNT_FWD_SQ*`NB_CNT_INC_W +: `NB_CNT_INC_W]         = {2'b00, cnt_fwd_sq[0]} + {2'b00, cnt_fwd_sq[1]};
    assign cnt_inc[`NB_CNT_FWD_SB*`NB_CNT_INC_W +: `NB_CNT_INC_W]         = {2'b00, cnt_fwd_sb[0]} + {2'b00, cnt_fwd_sb[1]};
    assign cnt_inc[`NB_CNT_STALL_LQ_FULL*`NB_CNT_INC_W +: `NB_CNT_INC_W]  = {2'b00, cnt_lq_full};
    assign cnt_inc[`NB_CNT_STALL_SQ_FULL*`NB_CNT_INC_W +: `NB_CNT_INC_W]  = {2'b00, cnt_sq_full};
    assign cnt_inc[`NB_CNT_STALL_SB_FULL*`NB_CNT_INC_W +: `NB_CNT_INC_W]  = {2'b00, cnt_sb_full};
    assign cnt_inc[`NB_CNT_STALL_WAIT_ST*`NB_CNT_INC_W +: `NB_CNT_INC_W]  = {2'b00, cnt_wait_st};
    assign cnt_inc[`NB_CNT_STALL_PRED*`NB_CNT_INC_W +: `NB_CNT_INC_W]     = {2'b00, cnt_pred};
    assign cnt_inc[`NB_CNT_STALL_L1_RETRY*`NB_CNT_INC_W +: `NB_CNT_INC_W] = {2'b00, cnt_l1_retry};
    assign cnt_inc[`NB_CNT_STALL_L1_MISS*`NB_CNT_INC_W +: `NB_CNT_INC_W]  = {2'b00, cnt_l1_miss};
    assign cnt_inc[`NB_CNT_STALL_TLB_MISS*`NB_CNT_INC_W +: `NB_CNT_INC_W] = {2'b00, cnt_tlb_miss};
    assign cnt_inc[`NB_CNT_PRED_CONFLICT*`NB_CNT_INC_W +: `NB_CNT_INC_W]  = {2'b00, cnt_conflict};
    assign cnt_inc[`NB_CNT_SQUASH_OTHER*`NB_CNT_INC_W +: `NB_CNT_INC_W]   = {2'b00, cnt_squash_other};
    assign cnt_inc[`NB_CNT_REPLAY_UNRES*`NB_CNT_INC_W +: `NB_CNT_INC_W]   = {2'b00, cnt_replay_unres};
    assign cnt_inc[`NB_CNT_REPLAY_EPOCH*`NB_CNT_INC_W +: `NB_CNT_INC_W]   = {2'b00, cnt_replay_epoch};
    assign cnt_inc[`NB_CNT_CHECK_SAVED*`NB_CNT_INC_W +: `NB_CNT_INC_W]    = cnt_check_saved;

endmodule
