// ============================================================================
// nb_lsu_replay.v : in-order check, pipelined replay, compare and squash
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_replay #(
    parameter LQ_DEPTH   = 96,
    parameter SQ_DEPTH   = 64,
    parameter EPOCH_W    = `NB_EPOCH_W,
    parameter SEQ_W      = `NB_SEQ_W,
    parameter GRAN_SET_W = `NB_GRAN_SET_W,
    parameter GRAN_TAG_W = `NB_GRAN_W - GRAN_SET_W,
    parameter LQ_IDX_W   = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W   = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W   = LQ_IDX_W + 1,
    parameter SQ_PTR_W   = SQ_IDX_W + 1
) (
    input wire clk,
    input wire rst,

    // configuration
    input wire [`NB_FILTER_W-1:0] filter,
    input wire                    achk_en,

    // L1D event port
    input wire                  s_ev_inv_valid,
    input wire [`NB_LINE_W-1:0] s_ev_inv_line,
    input wire                  s_ev_fill_valid,
    input wire [`NB_MSHR_W-1:0] s_ev_fill_mshr,

    // epochs
    output wire [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs,
    output wire [            EPOCH_W-1:0] fill_epoch,
    output wire [            EPOCH_W-1:0] rpl_epoch,
    output wire [        `NB_BUCKETS-1:0] snoop_wrap,
    output wire                           fill_wrap,
    output wire                           rpl_wrap,
    output wire                           any_wrap,

    // store queue drain, for the store numbers and the granule table
    input  wire                      drain,
    input  wire                      drn_fire,
    input  wire                      drn_writes,
    input  wire [    `NB_LINE_W-1:0] drn_line,
    input  wire [`NB_LINE_BYTES-1:0] drn_mask,
    output wire                      seq_wrap,

    // pointers, commit and flush
    input  wire [ LQ_PTR_W-1:0] lq_head_ptr,
    input  wire [ LQ_PTR_W-1:0] lq_tail_ptr,
    input  wire [ SQ_PTR_W-1:0] sq_head_ptr,
    input  wire [`NB_TAG_W-1:0] head_tag,
    input  wire [          2:0] commit_n,
    input  wire                 flush_valid,
    input  wire [`NB_TAG_W-1:0] flush_tag,
    output wire [ LQ_PTR_W-1:0] rpl_ptr,
    output wire [ LQ_PTR_W-1:0] win_ptr,
    output wire [          2:0] ready_n,

    // window at rpl_ptr
    input wire [               3:0] win_valid,
    input wire [               3:0] win_done,
    input wire [               3:0] win_nocheck,
    input wire [               3:0] win_reord,
    input wire [               3:0] win_unres,
    input wire [               3:0] win_wrapped,
    input wire [               3:0] win_split,
    input wire [     4*EPOCH_W-1:0] win_snoop0,
    input wire [     4*EPOCH_W-1:0] win_snoop1,
    input wire [4*`NB_BUCKET_W-1:0] win_bucket0,
    input wire [4*`NB_BUCKET_W-1:0] win_bucket1,
    input wire [     4*EPOCH_W-1:0] win_fill,
    input wire [     4*EPOCH_W-1:0] win_rpl,
    input wire [    4*SQ_PTR_W-1:0] win_sq_pos,
    input wire [    4*SQ_PTR_W-1:0] win_bound,
    input wire [  4*GRAN_SET_W-1:0] win_gran0,
    input wire [  4*GRAN_SET_W-1:0] win_gran1,
    input wire [               3:0] win_gran1_en,
    input wire [  4*GRAN_TAG_W-1:0] win_tag0,
    input wire [  4*GRAN_TAG_W-1:0] win_tag1,

    // detail of the entry at rpl_ptr
    input wire [     `NB_TAG_W-1:0] det_tag,
    input wire [      `NB_PA_W-1:0] det_pa,
    input wire [    `NB_LINE_W-1:0] det_pa_hi,
    input wire [    `NB_SIZE_W-1:0] det_size,
    input wire                      det_signed,
    input wire [      SQ_PTR_W-1:0] det_sq_pos,
    input wire [`NB_SSIT_IDX_W-1:0] det_ssit,
    input wire [`NB_SSIT_IDX_W-1:0] det_unres_ssit,

    // premature value read
    output wire                val_rd_en,
    output wire [LQ_IDX_W-1:0] val_rd_idx,
    input  wire [`NB_XLEN-1:0] val_rd_data,

    // store buffer merge, sampled in the request cycle, data one cycle later
    output wire                       sbr_valid,
    output wire [     `NB_LINE_W-1:0] sbr_line,
    output wire [                2:0] sbr_dw,
    input  wire [8*`NB_WIN_BYTES-1:0] sbr_data,
    input  wire [  `NB_WIN_BYTES-1:0] sbr_mask,

    // L1D replay read port
    output wire                       m_rp_req_valid,
    output wire [       `NB_PA_W-1:0] m_rp_req_addr,
    output wire [    `NB_RKIND_W-1:0] m_rp_req_kind,
    output wire                       m_rp_req_mshr_valid,
    output wire [     `NB_MSHR_W-1:0] m_rp_req_mshr,
    input  wire                       m_rp_resp_valid,
    input  wire [     `NB_RESP_W-1:0] m_rp_resp_code,
    input  wire [     `NB_MSHR_W-1:0] m_rp_resp_mshr,
    input  wire [8*`NB_WIN_BYTES-1:0] m_rp_resp_data,

    // head-op reads from the store buffer
    input  wire                       hop_rd_valid,
    output wire                       hop_rd_ready,
    input  wire [       `NB_PA_W-1:0] hop_rd_addr,
    input  wire [    `NB_RKIND_W-1:0] hop_rd_kind,
    input  wire                       hop_rd_mshr_valid,
    input  wire [     `NB_MSHR_W-1:0] hop_rd_mshr,
    output wire                       hop_resp_valid,
    output wire [     `NB_RESP_W-1:0] hop_resp_code,
    output wire [     `NB_MSHR_W-1:0] hop_resp_mshr,
    output wire [8*`NB_WIN_BYTES-1:0] hop_resp_data,

    // late result and squash
    input  wire                 hop_late_valid,
    input  wire [`NB_TAG_W-1:0] hop_late_tag,
    input  wire [ `NB_XLEN-1:0] hop_late_data,
    output wire                 m_late_valid,
    output wire [`NB_TAG_W-1:0] m_late_tag,
    output wire [ `NB_XLEN-1:0] m_late_data,
    output wire                 m_squash_valid,
    output wire [`NB_TAG_W-1:0] m_squash_tag,

    // predictor training
    output wire                      train_valid,
    output wire [`NB_SSIT_IDX_W-1:0] train_load_ssit,
    output wire [`NB_SSIT_IDX_W-1:0] train_store_ssit,

    // counters
    output wire       cnt_replay,
    output wire       cnt_squash_unres,
    output wire       cnt_squash_epoch,
    output wire       cnt_squash_both,
    output wire       cnt_squash_other,
    output wire       cnt_replay_unres,
    output wire       cnt_replay_epoch,
    output wire [2:0] cnt_check_saved
);

    // ========================================================================
    // Local parameters
    // ========================================================================
    localparam BUCKET_W = `NB_BUCKET_W;
    localparam WIN_BITS = 8 * `NB_WIN_BYTES;
    localparam HALF_BITS = `NB_XLEN;
    localparam TAG_W = `NB_TAG_W;
    localparam SSIT_W = `NB_SSIT_IDX_W;

    localparam [LQ_IDX_W:0] LQ_SIZE = LQ_DEPTH[LQ_IDX_W:0];
    localparam [TAG_W-1:0] TAG_ONE = 1;

    // Load fields carried from the read pointer to the compare stage
    localparam F_UNRES_SSIT = 0;
    localparam F_SSIT = F_UNRES_SSIT + SSIT_W;
    localparam F_BUCKET1 = F_SSIT + SSIT_W;
    localparam F_BUCKET0 = F_BUCKET1 + BUCKET_W;
    localparam F_UNRES = F_BUCKET0 + BUCKET_W;
    localparam F_REORD = F_UNRES + 1;
    localparam F_NOCHECK = F_REORD + 1;
    localparam F_SPLIT = F_NOCHECK + 1;
    localparam F_SIGNED = F_SPLIT + 1;
    localparam F_SIZE = F_SIGNED + 1;
    localparam F_OFFSET = F_SIZE + `NB_SIZE_W;
    localparam F_TAG = F_OFFSET + 3;
    localparam F_SAVED = F_TAG + TAG_W;
    localparam INFO_W = F_SAVED + 1;

    // Change flags, each set by an event since the load executed
    localparam C_SNOOP = 0;
    localparam C_FILL = 1;
    localparam C_OLDER = 2;
    localparam CHG_W = 3;

    // ========================================================================
    // Pointer helpers
    // ========================================================================
    // Distance a - b in entries, for pointers inside one queue lap
    function [LQ_IDX_W:0] lq_dist;
        input [LQ_PTR_W-1:0] a;
        input [LQ_PTR_W-1:0] b;
        begin
            if (a[LQ_IDX_W] == b[LQ_IDX_W]) begin
                lq_dist = {1'b0, a[LQ_IDX_W-1:0]} - {1'b0, b[LQ_IDX_W-1:0]};
            end else begin
                lq_dist = {1'b0, a[LQ_IDX_W-1:0]} + LQ_SIZE - {1'b0, b[LQ_IDX_W-1:0]};
            end
        end
    endfunction

    function [LQ_PTR_W-1:0] lq_ptr_add;
        input [LQ_PTR_W-1:0] ptr;
        input [2:0] count;
        reg [LQ_IDX_W+2:0] sum;
        begin
            sum = {3'b000, ptr[LQ_IDX_W-1:0]} + {{LQ_IDX_W{1'b0}}, count};
            if (sum >= {2'b00, LQ_SIZE}) begin
                sum        = sum - {2'b00, LQ_SIZE};
                lq_ptr_add = {~ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
            end else begin
                lq_ptr_add = {ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
            end
        end
    endfunction

    // ========================================================================
    // Epoch counters and window decision
    // ========================================================================
    wire [BUCKET_W-1:0] inv_bucket;
    wire                snoop_changed;
    wire                fill_changed;
    wire                older_replayed;
    wire [         3:0] need_replay;
    wire [         3:0] undecided;
    wire                first_unres;
    wire [         3:0] check_saved;
    wire [         3:0] chk_valid;
    wire [         3:0] chk_hit;
    wire                rpl_issue;
    wire                rpl_taken;
    wire                rpl_pending;
    wire                fill_event;
    wire                live;

    // Nothing is requested, accepted or reported while in reset
    assign live = !rst;

    nb_lsu_replay_filter #(
        .EPOCH_W(EPOCH_W)
    ) u_filter (
        .clk           (clk),
        .rst           (rst),
        .filter        (filter),
        .achk_en       (achk_en),
        .s_ev_inv_valid(s_ev_inv_valid),
        .s_ev_inv_line (s_ev_inv_line),
        .fill_event    (fill_event),
        .rpl_taken     (rpl_taken),
        .rpl_pending   (rpl_pending),
        .snoop_epochs  (snoop_epochs),
        .fill_epoch    (fill_epoch),
        .rpl_epoch     (rpl_epoch),
        .snoop_wrap    (snoop_wrap),
        .fill_wrap     (fill_wrap),
        .rpl_wrap      (rpl_wrap),
        .any_wrap      (any_wrap),
        .inv_bucket    (inv_bucket),
        .win_reord     (win_reord),
        .win_unres     (win_unres),
        .win_wrapped   (win_wrapped),
        .win_split     (win_split),
        .win_snoop0    (win_snoop0),
        .win_snoop1    (win_snoop1),
        .win_bucket0   (win_bucket0),
        .win_bucket1   (win_bucket1),
        .win_fill      (win_fill),
        .win_rpl       (win_rpl),
        .chk_valid     (chk_valid),
        .chk_hit       (chk_hit),
        .snoop_changed (snoop_changed),
        .fill_changed  (fill_changed),
        .older_replayed(older_replayed),
        .need_replay   (need_replay),
        .undecided     (undecided),
        .first_unres   (first_unres),
        .check_saved   (check_saved)
    );

    // ========================================================================
    // Read and check pointers
    // ========================================================================
    reg  [LQ_PTR_W-1:0] rd_reg;
    reg  [LQ_PTR_W-1:0] chk_reg;
    wire [LQ_PTR_W-1:0] chk_ptr;
    wire [  LQ_IDX_W:0] tail_depth;
    wire [  LQ_IDX_W:0] rd_depth;
    wire [  LQ_IDX_W:0] chk_depth;
    wire                rd_beyond;
    wire                chk_beyond;
    wire [  LQ_IDX_W:0] rd_avail;
    wire [  LQ_IDX_W:0] checked;
    reg  [  LQ_IDX_W:0] commit_count;
    wire [  LQ_IDX_W:0] ready_left;

    // Pull a pointer back to the tail when a flush has removed entries it passed
    assign tail_depth = lq_dist(lq_tail_ptr, lq_head_ptr);
    assign rd_depth   = lq_dist(rd_reg, lq_head_ptr);
    assign chk_depth  = lq_dist(chk_reg, lq_head_ptr);
    assign rd_beyond  = rd_depth > tail_depth;
    assign chk_beyond = chk_depth > tail_depth;
    assign rpl_ptr    = rd_beyond ? lq_tail_ptr : rd_reg;
    assign chk_ptr    = chk_beyond ? lq_tail_ptr : chk_reg;
    assign rd_avail   = rd_beyond ? {(LQ_IDX_W + 1) {1'b0}} : tail_depth - rd_depth;

    // The window is read at the read register itself, which keeps the
    // pull-back compare off the window read. A pulled-back pointer has no
    // entry ready, so what is read there is never used.
    assign win_ptr    = rd_reg;

    // Commit-ready count of the checked entries
    always @(*) begin
        commit_count      = {(LQ_IDX_W + 1) {1'b0}};
        commit_count[2:0] = commit_n;
    end

    assign checked    = chk_beyond ? tail_depth : chk_depth;
    assign ready_left = (checked > commit_count) ? checked - commit_count : {(LQ_IDX_W + 1) {1'b0}};
    assign ready_n    = (ready_left > 4) ? 3'd4 : ready_left[2:0];

    // ========================================================================
    // Flush compare
    // ========================================================================
    wire [TAG_W-1:0] flush_age;

    assign flush_age = flush_tag - head_tag;

    // Every signal a function reads is an argument, so simulation and the
    // netlist re-evaluate it on the same changes
    function removed_by_flush;
        input [TAG_W-1:0] tag;
        input valid;
        input [TAG_W-1:0] head;
        input [TAG_W-1:0] age;
        begin
            removed_by_flush = valid && ((tag - head) >= age);
        end
    endfunction

    // ========================================================================
    // Pipeline state
    // ========================================================================
    // Request stage, one load or one line of a split load
    reg                     rq_valid_reg;
    reg                     rq_read_reg;
    reg                     rq_last_reg;
    reg [     `NB_PA_W-1:0] rq_addr_reg;
    reg [     LQ_IDX_W-1:0] rq_idx_reg;
    reg [       INFO_W-1:0] rq_info_reg;
    reg [        CHG_W-1:0] rq_chg_reg;

    // SB data and premature value stage
    reg                     s1_valid_reg;
    reg                     s1_read_reg;
    reg                     s1_last_reg;
    reg [       INFO_W-1:0] s1_info_reg;
    reg [        CHG_W-1:0] s1_chg_reg;

    // L1D response stage
    reg                     s2_valid_reg;
    reg                     s2_read_reg;
    reg                     s2_last_reg;
    reg [       INFO_W-1:0] s2_info_reg;
    reg [        CHG_W-1:0] s2_chg_reg;
    reg [     WIN_BITS-1:0] s2_sb_data_reg;
    reg [`NB_WIN_BYTES-1:0] s2_sb_mask_reg;
    reg [     `NB_XLEN-1:0] s2_prem_reg;

    // Compare stage
    reg                     s3_valid_reg;
    reg                     s3_read_reg;
    reg [       INFO_W-1:0] s3_info_reg;
    reg [        CHG_W-1:0] s3_chg_reg;
    reg                     s3_hit_reg;
    reg                     s3_miss_reg;
    reg [   `NB_MSHR_W-1:0] s3_mshr_reg;
    reg [     `NB_XLEN-1:0] s3_prem_reg;

    // First line of a split load, kept for its compare
    reg                     lo_sent_reg;
    reg                     lo_hit_reg;
    reg                     lo_miss_reg;
    reg                     lo_filled_reg;
    reg [   `NB_MSHR_W-1:0] lo_mshr_reg;

    // merged read data
    reg [     WIN_BITS-1:0] data_lo_reg;
    reg [    HALF_BITS-1:0] data_hi_reg;

    // Load at the check pointer waiting for the fill of a missed line
    reg [              1:0] hold_reg;
    reg [   `NB_MSHR_W-1:0] hold_mshr0_reg;
    reg [   `NB_MSHR_W-1:0] hold_mshr1_reg;
    reg [        TAG_W-1:0] hold_tag_reg;

    // Mismatch waiting for the late port
    reg                     late_valid_reg;
    reg [        TAG_W-1:0] late_tag_reg;
    reg [     `NB_XLEN-1:0] late_data_reg;
    reg                     late_unres_reg;
    reg                     late_epoch_reg;
    reg [       SSIT_W-1:0] late_ssit_reg;
    reg [       SSIT_W-1:0] late_unres_ssit_reg;

    reg                     wait_flush_reg;
    reg [        TAG_W-1:0] younger_tag_reg;
    reg                     own1_hop_reg;
    reg                     own2_hop_reg;
    reg                     own1_io_reg;
    reg                     own2_io_reg;
    reg                     hop_ready_reg;

    // ========================================================================
    // Events seen by loads in flight
    // ========================================================================
    function [CHG_W-1:0] chg_update;
        input [CHG_W-1:0] chg;
        input [INFO_W-1:0] info;
        input inv_valid;
        input [BUCKET_W-1:0] bucket;
        input fill_valid;
        input older_taken;
        begin
            chg_update = chg;
            if (inv_valid &&
                ((bucket == info[F_BUCKET0+:BUCKET_W]) ||
                 (info[F_SPLIT] && (bucket == info[F_BUCKET1+:BUCKET_W])))) begin
                chg_update[C_SNOOP] = 1'b1;
            end
            if (fill_valid) begin
                chg_update[C_FILL] = 1'b1;
            end
            if (older_taken) begin
                chg_update[C_OLDER] = 1'b1;
            end
        end
    endfunction

    // ========================================================================
    // Read pointer stage
    // ========================================================================
    wire [       3:0] entry_ready;
    wire [       3:0] entry_pass;
    wire              busy;
    wire              fast;
    wire              rq_go;
    wire              rq_free;
    wire              sq_clear;
    wire              r0_ok;
    wire              r0_need;
    wire              r0_read;
    wire              r0_skip;
    wire              r0_load;
    wire              r0_first_line;
    wire              r0_advance;
    wire [INFO_W-1:0] r0_info;
    wire [ CHG_W-1:0] r0_chg;
    wire              r0_older;

    genvar w;
    generate
        for (w = 0; w < 4; w = w + 1) begin : g_win
            assign entry_ready[w] = win_valid[w] && win_done[w] && (rd_avail > w);
            assign entry_pass[w]  = entry_ready[w] && (win_nocheck[w] || (!undecided[w] && !need_replay[w]));
        end
    endgenerate

    // Address check of the unresolved flag, bytes of the first window entry
    wire [ 3:0] first_len;
    wire [15:0] first_bytes;

    assign first_len   = 4'd1 << det_size;
    assign first_bytes = ((16'd1 << first_len) - 16'd1) << det_pa[2:0];

    nb_lsu_store_window #(
        .LQ_DEPTH  (LQ_DEPTH),
        .SQ_DEPTH  (SQ_DEPTH),
        .SEQ_W     (SEQ_W),
        .GRAN_SET_W(GRAN_SET_W),
        .GRAN_TAG_W(GRAN_TAG_W),
        .LQ_IDX_W  (LQ_IDX_W),
        .SQ_IDX_W  (SQ_IDX_W),
        .LQ_PTR_W  (LQ_PTR_W),
        .SQ_PTR_W  (SQ_PTR_W)
    ) u_store_window (
        .clk         (clk),
        .rst         (rst),
        .drain       (drain),
        .drn_fire    (drn_fire),
        .drn_writes  (drn_writes),
        .drn_line    (drn_line),
        .drn_mask    (drn_mask),
        .seq_wrap    (seq_wrap),
        .rpl_ptr     (win_ptr),
        .sq_head_ptr (sq_head_ptr),
        .flush_valid (flush_valid),
        .win_ready   (entry_ready),
        .win_sq_pos  (win_sq_pos),
        .win_bound   (win_bound),
        .win_gran0   (win_gran0),
        .win_gran1   (win_gran1),
        .win_gran1_en(win_gran1_en),
        .win_tag0    (win_tag0),
        .win_tag1    (win_tag1),
        .first_bytes (first_bytes),
        .chk_valid   (chk_valid),
        .chk_hit     (chk_hit)
    );

    // Loads pass straight from the window while nothing is in flight
    assign busy = rq_valid_reg || s1_valid_reg || s2_valid_reg || s3_valid_reg;
    assign fast = !busy && !late_valid_reg && !wait_flush_reg && (hold_reg == 2'b00);

    assign rq_go = rq_valid_reg && (!rq_read_reg || !hop_rd_valid);
    assign rq_free = !rq_valid_reg || rq_go;

    // The store queue head never passes a load's position, so the check
    // made here still holds when the request leaves a cycle later.
    assign sq_clear = (sq_head_ptr == det_sq_pos);

    assign r0_ok   = live && !flush_valid && !wait_flush_reg && !late_valid_reg &&
                     (hold_reg == 2'b00) && rq_free && entry_ready[0] &&
                     (win_nocheck[0] || !undecided[0]);
    assign r0_need = !win_nocheck[0] && need_replay[0];
    assign r0_read = r0_ok && r0_need && sq_clear;
    assign r0_skip = r0_ok && !r0_need && busy;
    assign r0_load = r0_read || r0_skip;

    assign r0_first_line = r0_read && win_split[0] && !lo_sent_reg;
    assign r0_advance = r0_load && !r0_first_line;

    // The replay epoch counts only reads taken at compare, so it never holds
    // this load's own first line or a younger load's dropped read.
    assign r0_older = older_replayed || rpl_taken;

    assign r0_info = {
        check_saved[0] && !win_nocheck[0],
        det_tag,
        det_pa[2:0],
        det_size,
        det_signed,
        win_split[0],
        win_nocheck[0],
        win_reord[0],
        first_unres,
        win_bucket0[BUCKET_W-1:0],
        win_bucket1[BUCKET_W-1:0],
        det_ssit,
        det_unres_ssit
    };
    assign r0_chg = chg_update({r0_older, fill_changed, snoop_changed}, r0_info,
                               s_ev_inv_valid, inv_bucket, fill_event, rpl_taken);

    // ========================================================================
    // Compare stage
    // ========================================================================
    wire                s3_removed;
    wire                s3_live;
    wire                s3_unres;
    wire                s3_reord_eff;
    wire                s3_need;
    wire                s3_split;
    wire                s3_all_hit;
    wire                s3_data;
    wire                s3_pass;
    wire                s3_mismatch;
    wire                s3_stop;
    wire                kill;
    wire                fill_now_lo;
    wire                fill_now_s3;
    wire                wait_line0;
    wire                wait_line1;
    wire                epoch_cause;
    wire                s3_order_term;
    wire                value_match;
    wire [`NB_XLEN-1:0] replay_value;

    assign s3_removed = removed_by_flush(s3_info_reg[F_TAG+:TAG_W], flush_valid,
                                         head_tag, flush_age);
    assign s3_live = s3_valid_reg && !s3_removed;
    assign s3_unres = s3_info_reg[F_UNRES];
    assign s3_split = s3_info_reg[F_SPLIT];
    assign s3_reord_eff = s3_info_reg[F_REORD] || s3_chg_reg[C_OLDER];

    // Final decision, after every older load has passed
    assign s3_need = !s3_info_reg[F_NOCHECK] &&
                     ((filter == `NB_FILTER_ALL) ||
                      ((filter == `NB_FILTER_NO_REORD) && (s3_reord_eff || s3_unres)) ||
                      ((filter == `NB_FILTER_NUS_NRS) && (s3_unres || (s3_reord_eff && s3_chg_reg[C_SNOOP]))) ||
                      ((filter == `NB_FILTER_NUS_NRM) && (s3_unres || (s3_reord_eff && s3_chg_reg[C_FILL]))));

    assign s3_all_hit = s3_hit_reg && (!s3_split || lo_hit_reg);
    assign s3_data = s3_read_reg && s3_all_hit;
    assign s3_pass = s3_live && (!s3_need || (s3_data && value_match));
    assign s3_mismatch = s3_live && s3_need && s3_data && !value_match;
    assign s3_stop = s3_live && s3_need && !s3_data;

    // Younger loads in flight are dropped and read again
    assign kill = s3_mismatch || s3_stop;

    // A fill can come in the compare cycle, after the miss response
    assign fill_now_lo = s_ev_fill_valid && (s_ev_fill_mshr == lo_mshr_reg);
    assign fill_now_s3 = s_ev_fill_valid && (s_ev_fill_mshr == s3_mshr_reg);
    assign wait_line0 = s3_split ? (lo_miss_reg && !lo_filled_reg && !fill_now_lo) : (s3_miss_reg && !fill_now_s3);
    assign wait_line1 = s3_split && s3_miss_reg && !fill_now_s3;

    // Reorder or epoch term of the filter, for the replay cause counters
    assign s3_order_term = (filter == `NB_FILTER_NO_REORD) ? s3_reord_eff :
                           (filter == `NB_FILTER_NUS_NRS) ? (s3_reord_eff && s3_chg_reg[C_SNOOP]) :
                           (filter == `NB_FILTER_NUS_NRM) ? (s3_reord_eff && s3_chg_reg[C_FILL]) : 1'b0;

    assign epoch_cause = (filter == `NB_FILTER_NUS_NRS) ? s3_chg_reg[C_SNOOP] :
                         (filter == `NB_FILTER_NUS_NRM) ? s3_chg_reg[C_FILL] :
                         (s3_chg_reg[C_SNOOP] || s3_chg_reg[C_FILL]);

    nb_lsu_replay_cmp u_cmp (
        .data_lo     (data_lo_reg),
        .data_hi     (data_hi_reg),
        .split       (s3_split),
        .offset      (s3_info_reg[F_OFFSET+:3]),
        .size        (s3_info_reg[F_SIZE+:`NB_SIZE_W]),
        .signed_load (s3_info_reg[F_SIGNED]),
        .premature   (s3_prem_reg),
        .replay_value(replay_value),
        .value_match (value_match)
    );

    // ========================================================================
    // Late result and squash
    // ========================================================================
    wire late_removed;
    wire late_live;
    wire squash_fire;
    wire hold_removed;
    wire younger_removed;

    assign late_removed    = removed_by_flush(late_tag_reg, flush_valid, head_tag, flush_age);
    assign late_live       = late_valid_reg && !late_removed;
    assign squash_fire     = live && late_live && !hop_late_valid;
    assign hold_removed    = removed_by_flush(hold_tag_reg, flush_valid, head_tag, flush_age);
    assign younger_removed = removed_by_flush(younger_tag_reg, flush_valid, head_tag, flush_age);

    // ========================================================================
    // Pass count
    // ========================================================================
    wire [2:0] lead_after_first;
    reg  [2:0] pass_count_r;
    wire [2:0] pass_count;

    // verilog_format: off
    assign lead_after_first = !entry_pass[1] ? 3'd1 :
                              !entry_pass[2] ? 3'd2 :
                              !entry_pass[3] ? 3'd3 : 3'd4;
    // verilog_format: on

    always @(*) begin
        pass_count_r = 3'd0;
        if (!wait_flush_reg) begin
            if (late_valid_reg) begin
                pass_count_r = {2'b00, squash_fire};
            end else if (busy) begin
                pass_count_r = {2'b00, s3_pass};
            end else if (fast) begin
                if (entry_pass[0]) begin
                    pass_count_r = lead_after_first;
                end
            end
        end
    end

    assign pass_count = pass_count_r;

    // Flagged loads that pass with no replay because the check cleared the
    // unresolved term, from the window or from the compare stage
    wire [3:0] pass_prefix;
    wire [3:0] saved_fast;
    wire       saved_slow;
    wire [2:0] saved_count;

    assign pass_prefix = {&entry_pass[3:0], &entry_pass[2:0], &entry_pass[1:0], entry_pass[0]};
    assign saved_fast  = {4{fast}} & pass_prefix & check_saved & ~win_nocheck;
    assign saved_slow  = busy && !wait_flush_reg && !late_valid_reg && s3_pass && !s3_need &&
                         s3_info_reg[F_SAVED];
    assign saved_count = {2'b00, saved_fast[0]} + {2'b00, saved_fast[1]} + {2'b00, saved_fast[2]} +
                         {2'b00, saved_fast[3]} + {2'b00, saved_slow};

    // ========================================================================
    // Pointer registers
    // ========================================================================
    wire [LQ_PTR_W-1:0] rd_next;

    assign rd_next = kill ? chk_ptr : lq_ptr_add(rpl_ptr, (busy ? 3'd0 : pass_count) + {2'b00, r0_advance});

    always @(posedge clk) begin
        if (rst) begin
            rd_reg  <= {LQ_PTR_W{1'b0}};
            chk_reg <= {LQ_PTR_W{1'b0}};
        end else begin
            rd_reg  <= rd_next;
            chk_reg <= lq_ptr_add(chk_ptr, pass_count);
        end
    end

    // ========================================================================
    // Pipeline control
    // ========================================================================
    wire rq_removed;
    wire s1_removed;
    wire s2_removed;
    wire s2_hit;
    wire s2_miss;
    wire hop_take;

    assign rq_removed = removed_by_flush(rq_info_reg[F_TAG+:TAG_W], flush_valid,
                                         head_tag, flush_age);
    assign s1_removed = removed_by_flush(s1_info_reg[F_TAG+:TAG_W], flush_valid,
                                         head_tag, flush_age);
    assign s2_removed = removed_by_flush(s2_info_reg[F_TAG+:TAG_W], flush_valid,
                                         head_tag, flush_age);
    assign hop_take = hop_rd_valid && hop_rd_ready;

    assign s2_hit = s2_valid_reg && s2_read_reg && m_rp_resp_valid && (m_rp_resp_code == `NB_RESP_HIT);
    assign s2_miss = s2_valid_reg && s2_read_reg && m_rp_resp_valid && (m_rp_resp_code == `NB_RESP_MISS);

    always @(posedge clk) begin
        if (rst) begin
            rq_valid_reg   <= 1'b0;
            s1_valid_reg   <= 1'b0;
            s2_valid_reg   <= 1'b0;
            s3_valid_reg   <= 1'b0;
            lo_sent_reg    <= 1'b0;
            hold_reg       <= 2'b00;
            late_valid_reg <= 1'b0;
            wait_flush_reg <= 1'b0;
            own1_hop_reg   <= 1'b0;
            own2_hop_reg   <= 1'b0;
            own1_io_reg    <= 1'b0;
            own2_io_reg    <= 1'b0;
            hop_ready_reg  <= 1'b0;
        end else begin
            hop_ready_reg <= 1'b1;
            own1_hop_reg  <= hop_take;
            own2_hop_reg  <= own1_hop_reg;
            own1_io_reg   <= hop_take && (hop_rd_kind == `NB_RKIND_UNCACHED);
            own2_io_reg   <= own1_io_reg;

            // request stage
            if (kill || rq_removed) begin
                rq_valid_reg <= 1'b0;
            end else if (rq_free) begin
                rq_valid_reg <= r0_load;
            end

            // stages after the request
            s1_valid_reg <= rq_go && !rq_removed && !kill;
            s2_valid_reg <= s1_valid_reg && !s1_removed && !kill;
            s3_valid_reg <= s2_valid_reg && s2_last_reg && !s2_removed && !kill;

            // split load between its two lines
            if (kill || flush_valid || r0_advance) begin
                lo_sent_reg <= 1'b0;
            end else if (r0_first_line) begin
                lo_sent_reg <= 1'b1;
            end

            // missed load waits for its fills
            if (hold_removed) begin
                hold_reg <= 2'b00;
            end else if (s3_stop) begin
                hold_reg <= {wait_line1, wait_line0} & {2{s3_read_reg}};
            end else begin
                hold_reg <= hold_reg & ~{s_ev_fill_valid && (s_ev_fill_mshr == hold_mshr1_reg),
                                         s_ev_fill_valid && (s_ev_fill_mshr == hold_mshr0_reg)};
            end

            // mismatch until the squash is sent
            if (s3_mismatch) begin
                late_valid_reg <= 1'b1;
            end else if (squash_fire || late_removed) begin
                late_valid_reg <= 1'b0;
            end

            // Wait after a squash for a flush that removes every younger
            // entry. A younger branch flush keeps some of them, so it does
            // not end the wait.
            if (wait_flush_reg) begin
                if (younger_removed || (lq_tail_ptr == chk_ptr)) begin
                    wait_flush_reg <= 1'b0;
                end
            end else if (squash_fire) begin
                wait_flush_reg <= 1'b1;
            end
        end
    end

    // ========================================================================
    // Pipeline data
    // ========================================================================
    wire [WIN_BITS-1:0] merged;

    genvar k;
    generate
        for (k = 0; k < `NB_WIN_BYTES; k = k + 1) begin : g_merge
            assign merged[k*8+:8] = s2_sb_mask_reg[k] ? s2_sb_data_reg[k*8+:8] : m_rp_resp_data[k*8+:8];
        end
    endgenerate

    always @(posedge clk) begin
        // request stage
        if (rq_free && r0_load) begin
            rq_read_reg <= r0_read;
            rq_last_reg <= !r0_first_line;
            rq_addr_reg <= r0_first_line ? det_pa : (win_split[0] ? {det_pa_hi, 6'b000000} : det_pa);
            rq_idx_reg  <= rpl_ptr[LQ_IDX_W-1:0];
            rq_info_reg <= r0_info;
            rq_chg_reg  <= r0_chg;
        end else begin
            rq_chg_reg <= chg_update(rq_chg_reg, rq_info_reg, s_ev_inv_valid, inv_bucket, fill_event, rpl_taken);
        end

        // store buffer bytes and premature value
        s1_read_reg    <= rq_read_reg;
        s1_last_reg    <= rq_last_reg;
        s1_info_reg    <= rq_info_reg;
        s1_chg_reg     <= chg_update(rq_chg_reg, rq_info_reg,
                                     s_ev_inv_valid, inv_bucket, fill_event, rpl_taken);

        s2_read_reg    <= s1_read_reg;
        s2_last_reg    <= s1_last_reg;
        s2_info_reg    <= s1_info_reg;
        s2_chg_reg     <= chg_update(s1_chg_reg, s1_info_reg,
                                     s_ev_inv_valid, inv_bucket, fill_event, rpl_taken);
        s2_sb_data_reg <= sbr_data;
        s2_sb_mask_reg <= sbr_mask;
        s2_prem_reg    <= val_rd_data;

        // L1D response
        if (s2_valid_reg && !s2_last_reg) begin
            lo_hit_reg    <= s2_hit;
            lo_miss_reg   <= s2_miss;
            lo_mshr_reg   <= m_rp_resp_mshr;
            lo_filled_reg <= 1'b0;
        end else if (fill_now_lo) begin
            lo_filled_reg <= 1'b1;
        end
        if (s2_hit && (!s2_last_reg || !s2_info_reg[F_SPLIT])) begin
            data_lo_reg <= merged;
        end
        if (s2_hit && s2_last_reg && s2_info_reg[F_SPLIT]) begin
            data_hi_reg <= merged[HALF_BITS-1:0];
        end

        s3_read_reg <= s2_read_reg;
        s3_info_reg <= s2_info_reg;
        s3_chg_reg  <= chg_update(s2_chg_reg, s2_info_reg,
                                  s_ev_inv_valid, inv_bucket, fill_event, rpl_taken);
        s3_hit_reg  <= s2_hit;
        s3_miss_reg <= s2_miss;
        s3_mshr_reg <= m_rp_resp_mshr;
        s3_prem_reg <= s2_prem_reg;

        // fill wait
        if (s3_stop) begin
            hold_tag_reg   <= s3_info_reg[F_TAG+:TAG_W];
            hold_mshr0_reg <= s3_split ? lo_mshr_reg : s3_mshr_reg;
            hold_mshr1_reg <= s3_mshr_reg;
        end

        // mismatch result
        if (s3_mismatch) begin
            late_tag_reg        <= s3_info_reg[F_TAG+:TAG_W];
            younger_tag_reg     <= s3_info_reg[F_TAG+:TAG_W] + TAG_ONE;
            late_data_reg       <= replay_value;
            late_unres_reg      <= s3_unres;
            late_epoch_reg      <= epoch_cause;
            late_ssit_reg       <= s3_info_reg[F_SSIT+:SSIT_W];
            late_unres_ssit_reg <= s3_info_reg[F_UNRES_SSIT+:SSIT_W];
        end
    end

    // ========================================================================
    // Outputs
    // ========================================================================
    assign rpl_issue           = live && rq_go && rq_read_reg;

    // Reads taken at compare advance the replay epoch. A flush in the same
    // cycle is ignored here to keep the flush compare off the epoch path,
    // because the extra count can only mark loads the flush removes.
    assign rpl_taken           = live && s3_valid_reg && s3_need && s3_data;

    // Reads of older loads still in flight may be taken, so the select
    // decision counts them as taken to avoid a rewind at compare.
    assign rpl_pending         = (rq_valid_reg && rq_read_reg) || (s1_valid_reg && s1_read_reg) ||
                                 (s2_valid_reg && s2_read_reg) || (s3_valid_reg && s3_read_reg);

    // premature value, read as the load's last request leaves
    assign val_rd_en           = rpl_issue && rq_last_reg;
    assign val_rd_idx          = rq_idx_reg;

    // store buffer merge search
    assign sbr_valid           = rpl_issue;
    assign sbr_line            = rq_addr_reg[`NB_PA_W-1:`NB_LINE_OFF_W];
    assign sbr_dw              = rq_addr_reg[5:3];

    // replay port, head-op reads first
    assign hop_rd_ready        = live && hop_ready_reg;
    assign m_rp_req_valid      = hop_take || rpl_issue;
    assign m_rp_req_addr       = hop_rd_valid ? hop_rd_addr : rq_addr_reg;
    assign m_rp_req_kind       = hop_rd_valid ? hop_rd_kind : `NB_RKIND_REPLAY;
    assign m_rp_req_mshr_valid = hop_rd_valid && hop_rd_mshr_valid;
    assign m_rp_req_mshr       = hop_rd_valid ? hop_rd_mshr : {`NB_MSHR_W{1'b0}};

    assign hop_resp_valid      = live && own2_hop_reg && m_rp_resp_valid;
    assign hop_resp_code       = m_rp_resp_code;
    assign hop_resp_mshr       = m_rp_resp_mshr;
    assign hop_resp_data       = m_rp_resp_data;

    // An uncached read answered hit brings data in from outside without a
    // fill, so the fill epoch and the loads in flight count it as one.
    assign fill_event          = s_ev_fill_valid ||
                                 (hop_resp_valid && own2_io_reg && (m_rp_resp_code == `NB_RESP_HIT));

    // late result, head-op results first
    assign m_late_valid        = live && (hop_late_valid || late_live);
    assign m_late_tag          = hop_late_valid ? hop_late_tag : late_tag_reg;
    assign m_late_data         = hop_late_valid ? hop_late_data : late_data_reg;
    assign m_squash_valid      = squash_fire;
    assign m_squash_tag        = late_tag_reg;

    // training and counters
    assign train_valid         = squash_fire && late_unres_reg;
    assign train_load_ssit     = late_ssit_reg;
    assign train_store_ssit    = late_unres_ssit_reg;

    assign cnt_replay          = rpl_taken && !s3_removed;
    assign cnt_squash_unres    = squash_fire && late_unres_reg && !late_epoch_reg;
    assign cnt_squash_epoch    = squash_fire && !late_unres_reg && late_epoch_reg;
    assign cnt_squash_both     = squash_fire && late_unres_reg && late_epoch_reg;
    assign cnt_squash_other    = squash_fire && !late_unres_reg && !late_epoch_reg;
    assign cnt_replay_unres    = cnt_replay && s3_unres;
    assign cnt_replay_epoch    = cnt_replay && !s3_unres && s3_order_term;
    assign cnt_check_saved     = {3{live}} & saved_count;

endmodule
