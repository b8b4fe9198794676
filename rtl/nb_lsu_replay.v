// ============================================================================
// nb_lsu_replay.v : epochs, in-order check, replay, compare and squash
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_replay #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter EPOCH_W  = `NB_EPOCH_W,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input wire clk,
    input wire rst,

    // configuration
    input wire [`NB_FILTER_W-1:0] filter,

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

    // pointers and flush
    input  wire [ LQ_PTR_W-1:0] lq_head_ptr,
    input  wire [ LQ_PTR_W-1:0] lq_tail_ptr,
    input  wire [ SQ_PTR_W-1:0] sq_head_ptr,
    input  wire [`NB_TAG_W-1:0] head_tag,
    input  wire                 flush_valid,
    input  wire [`NB_TAG_W-1:0] flush_tag,
    output wire [ LQ_PTR_W-1:0] chk_ptr,

    // check window at chk_ptr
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

    // detail of the entry at chk_ptr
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
    output wire cnt_replay,
    output wire cnt_squash_unres,
    output wire cnt_squash_epoch,
    output wire cnt_squash_both,
    output wire cnt_squash_other
);

    // ========================================================================
    // Local parameters
    // ========================================================================
    localparam BUCKET_W = `NB_BUCKET_W;
    localparam BUCKETS = `NB_BUCKETS;
    localparam WIN_BITS = 8 * `NB_WIN_BYTES;
    localparam HALF_BITS = `NB_XLEN;

    localparam [LQ_IDX_W:0] LQ_SIZE = LQ_DEPTH[LQ_IDX_W:0];
    localparam [EPOCH_W-1:0] EPOCH_ONE = 1;
    localparam [EPOCH_W-1:0] EPOCH_LAST = {EPOCH_W{1'b1}};

    // Engine states
    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_READ = 2'd1;
    localparam [1:0] ST_CMP = 2'd2;
    localparam [1:0] ST_LATE = 2'd3;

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
    // Epoch counters
    // ========================================================================
    reg  [BUCKETS*EPOCH_W-1:0] snoop_epochs_reg;
    reg  [        EPOCH_W-1:0] fill_epoch_reg;
    reg  [        EPOCH_W-1:0] rpl_epoch_reg;

    wire [       BUCKET_W-1:0] inv_bucket;
    wire [        BUCKETS-1:0] snoop_inc;
    wire                       rpl_issue;
    wire                       live;

    // Nothing is requested, accepted or reported while in reset
    assign live = !rst;

    // The bucket hash reads page-offset bits only. The upper line bits and
    // the zero byte offset stay unused.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`NB_LINE_W-1:0] inv_line_unused;
    wire [          11:0] inv_page_off;
    assign inv_line_unused = s_ev_inv_line;
    assign inv_page_off    = {s_ev_inv_line[5:0], 6'b000000};
    /* verilator lint_on UNUSEDSIGNAL */
    assign inv_bucket = `NB_BUCKET_OF(inv_page_off);

    genvar b;
    generate
        for (b = 0; b < BUCKETS; b = b + 1) begin : g_bucket
            assign snoop_inc[b]  = live && s_ev_inv_valid && (inv_bucket == b);
            assign snoop_wrap[b] = snoop_inc[b] && (snoop_epochs_reg[b*EPOCH_W+:EPOCH_W] == EPOCH_LAST);

            always @(posedge clk) begin
                if (rst) begin
                    snoop_epochs_reg[b*EPOCH_W+:EPOCH_W] <= {EPOCH_W{1'b0}};
                end else if (snoop_inc[b]) begin
                    snoop_epochs_reg[b*EPOCH_W+:EPOCH_W] <= snoop_epochs_reg[b*EPOCH_W+:EPOCH_W] + EPOCH_ONE;
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            fill_epoch_reg <= {EPOCH_W{1'b0}};
            rpl_epoch_reg  <= {EPOCH_W{1'b0}};
        end else begin
            if (s_ev_fill_valid) begin
                fill_epoch_reg <= fill_epoch_reg + EPOCH_ONE;
            end
            if (rpl_issue) begin
                rpl_epoch_reg <= rpl_epoch_reg + EPOCH_ONE;
            end
        end
    end

    // A wrap pulses in the cycle of the increment that returns the counter to zero
    assign fill_wrap = live && s_ev_fill_valid && (fill_epoch_reg == EPOCH_LAST);
    assign rpl_wrap  = rpl_issue && (rpl_epoch_reg == EPOCH_LAST);
    assign any_wrap  = (|snoop_wrap) || fill_wrap || rpl_wrap;

    assign snoop_epochs = snoop_epochs_reg;
    assign fill_epoch   = fill_epoch_reg;
    assign rpl_epoch    = rpl_epoch_reg;

    // ========================================================================
    // Check pointer
    // ========================================================================
    reg  [LQ_PTR_W-1:0] chk_reg;
    wire [  LQ_IDX_W:0] chk_depth;
    wire [  LQ_IDX_W:0] tail_depth;
    wire                chk_beyond;
    wire [  LQ_IDX_W:0] chk_avail;
    wire [         2:0] pass_count;

    // Pull the pointer back to the tail when a flush has removed entries it passed
    assign chk_depth  = lq_dist(chk_reg, lq_head_ptr);
    assign tail_depth = lq_dist(lq_tail_ptr, lq_head_ptr);
    assign chk_beyond = chk_depth > tail_depth;
    assign chk_ptr    = chk_beyond ? lq_tail_ptr : chk_reg;
    assign chk_avail  = chk_beyond ? {(LQ_IDX_W + 1) {1'b0}} : tail_depth - chk_depth;

    always @(posedge clk) begin
        if (rst) begin
            chk_reg <= {LQ_PTR_W{1'b0}};
        end else begin
            chk_reg <= lq_ptr_add(chk_ptr, pass_count);
        end
    end

    // ========================================================================
    // Filter decision per window entry
    // ========================================================================
    wire [3:0] snoop_changed;
    wire [3:0] fill_changed;
    wire [3:0] reord_eff;
    wire [3:0] need_replay;
    wire [3:0] entry_ready;
    wire [3:0] entry_pass;

    genvar w;
    generate
        for (w = 0; w < 4; w = w + 1) begin : g_win
            wire [BUCKET_W-1:0] bucket0;
            wire [BUCKET_W-1:0] bucket1;
            wire [ EPOCH_W-1:0] epoch0;
            wire [ EPOCH_W-1:0] epoch1;
            wire                rpl_changed;

            assign bucket0 = win_bucket0[w*BUCKET_W+:BUCKET_W];
            assign bucket1 = win_bucket1[w*BUCKET_W+:BUCKET_W];
            assign epoch0  = snoop_epochs_reg[bucket0*EPOCH_W+:EPOCH_W];
            assign epoch1  = snoop_epochs_reg[bucket1*EPOCH_W+:EPOCH_W];

            assign snoop_changed[w] = win_wrapped[w] ||
                                      (win_snoop0[w*EPOCH_W+:EPOCH_W] != epoch0) ||
                                      (win_split[w] && (win_snoop1[w*EPOCH_W+:EPOCH_W] != epoch1));
            assign fill_changed[w] = win_wrapped[w] || (win_fill[w*EPOCH_W+:EPOCH_W] != fill_epoch_reg);

            // A replay of an older load after this one executed counts as reordering
            assign rpl_changed  = win_wrapped[w] || (win_rpl[w*EPOCH_W+:EPOCH_W] != rpl_epoch_reg);
            assign reord_eff[w] = win_reord[w] || rpl_changed;

            assign need_replay[w]   = (filter == `NB_FILTER_ALL) ||
                                      ((filter == `NB_FILTER_NO_REORD) && (reord_eff[w] || win_unres[w])) ||
                                      ((filter == `NB_FILTER_NUS_NRS) &&
                                       (win_unres[w] || (reord_eff[w] && snoop_changed[w]))) ||
                                      ((filter == `NB_FILTER_NUS_NRM) &&
                                       (win_unres[w] || (reord_eff[w] && fill_changed[w])));

            assign entry_ready[w] = win_valid[w] && win_done[w] && (chk_avail > w);
            assign entry_pass[w]  = entry_ready[w] && (win_nocheck[w] || !need_replay[w]);
        end
    endgenerate

    // ========================================================================
    // Replay engine
    // ========================================================================
    reg  [               1:0] state_reg;
    reg                       wait_flush_reg;
    reg                       first_req_reg;
    reg                       prem_load_reg;
    reg  [     `NB_TAG_W-1:0] rpl_tag_reg;
    reg  [      `NB_PA_W-1:0] rpl_pa_reg;
    reg  [    `NB_LINE_W-1:0] rpl_line_hi_reg;
    reg                       rpl_split_reg;
    reg  [    `NB_SIZE_W-1:0] rpl_size_reg;
    reg                       rpl_signed_reg;
    reg  [      SQ_PTR_W-1:0] rpl_sq_pos_reg;
    reg  [`NB_SSIT_IDX_W-1:0] rpl_ssit_reg;
    reg  [`NB_SSIT_IDX_W-1:0] rpl_unres_ssit_reg;
    reg                       rpl_unres_reg;
    reg                       rpl_epoch_cause_reg;
    reg  [      `NB_XLEN-1:0] prem_reg;

    // per half, 0 for the first line and 1 for the second line of a split load
    reg  [               1:0] req_pend_reg;
    reg  [               1:0] fill_wait_reg;
    reg  [               1:0] got_reg;
    reg  [    `NB_MSHR_W-1:0] mshr_lo_reg;
    reg  [    `NB_MSHR_W-1:0] mshr_hi_reg;

    // response routing, one stage per cycle of port latency
    reg                       own1_mine_reg;
    reg                       own1_half_reg;
    reg                       own1_hop_reg;
    reg                       own2_mine_reg;
    reg                       own2_half_reg;
    reg                       own2_hop_reg;
    reg                       hop_ready_reg;

    // store buffer bytes held until the L1D answers
    reg  [      WIN_BITS-1:0] sb_lo_data_reg;
    reg  [ `NB_WIN_BYTES-1:0] sb_lo_mask_reg;
    reg  [     HALF_BITS-1:0] sb_hi_data_reg;
    reg  [               7:0] sb_hi_mask_reg;

    // merged read data
    reg  [      WIN_BITS-1:0] data_lo_reg;
    reg  [     HALF_BITS-1:0] data_hi_reg;

    // mismatch result waiting for the late port
    reg  [      `NB_XLEN-1:0] late_data_reg;

    wire [     `NB_TAG_W-1:0] rpl_age;
    wire [     `NB_TAG_W-1:0] flush_age;
    wire                      abandon;
    wire                      start;
    wire                      epoch_cause;
    wire                      sq_clear;
    wire                      rpl_want;
    wire                      issue_half;
    wire [      `NB_PA_W-1:0] issue_addr;
    wire                      hop_take;
    wire                      resp_mine;
    wire                      resp_hit;
    wire                      resp_miss;
    wire                      resp_retry;
    wire [      WIN_BITS-1:0] merged_lo;
    wire [     HALF_BITS-1:0] merged_hi;
    wire [               1:0] got_next;
    wire [               1:0] got_need;
    wire                      fill_lo;
    wire                      fill_hi;
    wire                      squash_fire;

    // Entry under replay removed by a flush
    assign rpl_age   = rpl_tag_reg - head_tag;
    assign flush_age = flush_tag - head_tag;
    assign abandon   = flush_valid && (state_reg != ST_IDLE) && (rpl_age >= flush_age);

    // No start in a flush cycle, which may remove the entry
    assign start       = live && (state_reg == ST_IDLE) && !wait_flush_reg && !flush_valid &&
                         entry_ready[0] && !win_nocheck[0] && need_replay[0];

    assign epoch_cause = (filter == `NB_FILTER_NUS_NRS) ? snoop_changed[0] :
                         (filter == `NB_FILTER_NUS_NRM) ? fill_changed[0] :
                         (snoop_changed[0] || fill_changed[0]);

    // ------------------------------------------------------------------------
    // Request side
    // ------------------------------------------------------------------------
    assign sq_clear   = (sq_head_ptr == rpl_sq_pos_reg);
    assign rpl_want   = live && (state_reg == ST_READ) && sq_clear && (|req_pend_reg);
    assign rpl_issue  = rpl_want && !hop_rd_valid;
    assign issue_half = !req_pend_reg[0];
    assign issue_addr = issue_half ? {rpl_line_hi_reg, 6'b000000} : rpl_pa_reg;
    assign hop_take   = hop_rd_valid && hop_rd_ready;

    // ------------------------------------------------------------------------
    // Response side
    // ------------------------------------------------------------------------
    assign resp_mine  = own2_mine_reg && m_rp_resp_valid;
    assign resp_hit   = resp_mine && (m_rp_resp_code == `NB_RESP_HIT);
    assign resp_miss  = resp_mine && (m_rp_resp_code == `NB_RESP_MISS);
    assign resp_retry = resp_mine && !resp_hit && !resp_miss;

    genvar k;
    generate
        for (k = 0; k < `NB_WIN_BYTES; k = k + 1) begin : g_merge
            assign merged_lo[k*8+:8] = sb_lo_mask_reg[k] ? sb_lo_data_reg[k*8+:8] : m_rp_resp_data[k*8+:8];
        end
        for (k = 0; k < 8; k = k + 1) begin : g_merge_hi
            assign merged_hi[k*8+:8] = sb_hi_mask_reg[k] ? sb_hi_data_reg[k*8+:8] : m_rp_resp_data[k*8+:8];
        end
    endgenerate

    assign got_need = {rpl_split_reg, 1'b1};
    assign got_next = got_reg | {resp_hit && own2_half_reg, resp_hit && !own2_half_reg};
    assign fill_lo  = fill_wait_reg[0] && s_ev_fill_valid && (s_ev_fill_mshr == mshr_lo_reg);
    assign fill_hi  = fill_wait_reg[1] && s_ev_fill_valid && (s_ev_fill_mshr == mshr_hi_reg);

    // ------------------------------------------------------------------------
    // Compare stage
    // ------------------------------------------------------------------------
    wire [WIN_BITS-1:0] window_bytes;
    wire [`NB_XLEN-1:0] raw_value;
    reg  [`NB_XLEN-1:0] replay_value;
    reg  [`NB_XLEN-1:0] size_mask;
    wire                value_match;

    assign window_bytes = {
        rpl_split_reg ? data_hi_reg : data_lo_reg[WIN_BITS-1:HALF_BITS], data_lo_reg[HALF_BITS-1:0]
    };
    assign raw_value = window_bytes[{1'b0, rpl_pa_reg[2:0], 3'b000}+:`NB_XLEN];

    always @(*) begin
        case (rpl_size_reg)
            `NB_SZ_BYTE: begin
                size_mask    = 64'h0000_0000_0000_00ff;
                replay_value = {{56{rpl_signed_reg && raw_value[7]}}, raw_value[7:0]};
            end
            `NB_SZ_HALF: begin
                size_mask    = 64'h0000_0000_0000_ffff;
                replay_value = {{48{rpl_signed_reg && raw_value[15]}}, raw_value[15:0]};
            end
            `NB_SZ_WORD: begin
                size_mask    = 64'h0000_0000_ffff_ffff;
                replay_value = {{32{rpl_signed_reg && raw_value[31]}}, raw_value[31:0]};
            end
            default: begin
                size_mask    = 64'hffff_ffff_ffff_ffff;
                replay_value = raw_value;
            end
        endcase
    end

    assign value_match = ((replay_value ^ prem_reg) & size_mask) == {`NB_XLEN{1'b0}};

    // ------------------------------------------------------------------------
    // Pass count
    // ------------------------------------------------------------------------
    wire [2:0] lead_after_first;
    reg  [2:0] pass_count_r;

    assign squash_fire = live && (state_reg == ST_LATE) && !hop_late_valid;

    assign lead_after_first = !entry_pass[1] ? 3'd1 :
                              !entry_pass[2] ? 3'd2 :
                              !entry_pass[3] ? 3'd3 : 3'd4;

    always @(*) begin
        pass_count_r = 3'd0;
        if (!wait_flush_reg) begin
            case (state_reg)
                ST_IDLE: begin
                    if (entry_pass[0]) begin
                        pass_count_r = lead_after_first;
                    end
                end
                ST_CMP: begin
                    if (value_match) begin
                        pass_count_r = lead_after_first;
                    end
                end
                ST_LATE: begin
                    if (squash_fire) begin
                        pass_count_r = 3'd1;
                    end
                end
                default: pass_count_r = 3'd0;
            endcase
        end
    end

    assign pass_count = pass_count_r;

    // ------------------------------------------------------------------------
    // Control registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (rst) begin
            state_reg      <= ST_IDLE;
            wait_flush_reg <= 1'b0;
            first_req_reg  <= 1'b0;
            prem_load_reg  <= 1'b0;
            req_pend_reg   <= 2'b00;
            fill_wait_reg  <= 2'b00;
            got_reg        <= 2'b00;
            own1_mine_reg  <= 1'b0;
            own1_hop_reg   <= 1'b0;
            own2_mine_reg  <= 1'b0;
            own2_hop_reg   <= 1'b0;
            hop_ready_reg  <= 1'b0;
        end else begin
            hop_ready_reg <= 1'b1;
            prem_load_reg <= start;
            own1_hop_reg  <= hop_take;
            own2_hop_reg  <= own1_hop_reg;

            // Only stage one is cleared on an abandon. A response already in
            // stage two arrives while the engine is idle, because no replay
            // starts in a flush cycle.
            own1_mine_reg <= rpl_issue && !abandon;
            own2_mine_reg <= own1_mine_reg;

            if (rpl_issue) begin
                first_req_reg <= 1'b0;
            end

            // wait for the flush of younger entries after a squash
            if (wait_flush_reg) begin
                if (flush_valid || (lq_tail_ptr == chk_ptr)) begin
                    wait_flush_reg <= 1'b0;
                end
            end else if (squash_fire && !abandon) begin
                wait_flush_reg <= 1'b1;
            end

            if (abandon) begin
                state_reg     <= ST_IDLE;
                req_pend_reg  <= 2'b00;
                fill_wait_reg <= 2'b00;
                got_reg       <= 2'b00;
            end else begin
                case (state_reg)
                    ST_IDLE: begin
                        if (start) begin
                            state_reg     <= ST_READ;
                            first_req_reg <= 1'b1;
                            req_pend_reg  <= {win_split[0], 1'b1};
                            fill_wait_reg <= 2'b00;
                            got_reg       <= 2'b00;
                        end
                    end
                    ST_READ: begin
                        req_pend_reg  <= (req_pend_reg & ~({issue_half, !issue_half} & {2{rpl_issue}})) |
                                         {fill_hi || (resp_retry && own2_half_reg),
                                          fill_lo || (resp_retry && !own2_half_reg)};
                        fill_wait_reg <= (fill_wait_reg & ~{fill_hi, fill_lo}) |
                                         {resp_miss && own2_half_reg, resp_miss && !own2_half_reg};
                        got_reg <= got_next;
                        if ((got_next & got_need) == got_need) begin
                            state_reg <= ST_CMP;
                        end
                    end
                    ST_CMP: begin
                        state_reg <= value_match ? ST_IDLE : ST_LATE;
                    end
                    default: begin
                        if (squash_fire) begin
                            state_reg <= ST_IDLE;
                        end
                    end
                endcase
            end
        end
    end

    // ------------------------------------------------------------------------
    // Datapath registers
    // ------------------------------------------------------------------------
    always @(posedge clk) begin
        if (start) begin
            rpl_tag_reg         <= det_tag;
            rpl_pa_reg          <= det_pa;
            rpl_line_hi_reg     <= det_pa_hi;
            rpl_split_reg       <= win_split[0];
            rpl_size_reg        <= det_size;
            rpl_signed_reg      <= det_signed;
            rpl_sq_pos_reg      <= det_sq_pos;
            rpl_ssit_reg        <= det_ssit;
            rpl_unres_ssit_reg  <= det_unres_ssit;
            rpl_unres_reg       <= win_unres[0];
            rpl_epoch_cause_reg <= epoch_cause;
        end

        if (prem_load_reg) begin
            prem_reg <= val_rd_data;
        end

        own1_half_reg <= issue_half;
        own2_half_reg <= own1_half_reg;

        if (own1_mine_reg && !own1_half_reg) begin
            sb_lo_data_reg <= sbr_data;
            sb_lo_mask_reg <= sbr_mask;
        end
        if (own1_mine_reg && own1_half_reg) begin
            sb_hi_data_reg <= sbr_data[HALF_BITS-1:0];
            sb_hi_mask_reg <= sbr_mask[7:0];
        end

        if (resp_miss && !own2_half_reg) begin
            mshr_lo_reg <= m_rp_resp_mshr;
        end
        if (resp_miss && own2_half_reg) begin
            mshr_hi_reg <= m_rp_resp_mshr;
        end

        if (resp_hit && !own2_half_reg) begin
            data_lo_reg <= merged_lo;
        end
        if (resp_hit && own2_half_reg) begin
            data_hi_reg <= merged_hi;
        end

        if (state_reg == ST_CMP) begin
            late_data_reg <= replay_value;
        end
    end

    // ========================================================================
    // Outputs
    // ========================================================================
    // premature value, read as the replay starts
    assign val_rd_en  = start;
    assign val_rd_idx = chk_ptr[LQ_IDX_W-1:0];

    // store buffer merge search
    assign sbr_valid = rpl_issue;
    assign sbr_line  = issue_addr[`NB_PA_W-1:`NB_LINE_OFF_W];
    assign sbr_dw    = issue_addr[5:3];

    // replay port, head-op reads first
    assign hop_rd_ready        = live && hop_ready_reg;
    assign m_rp_req_valid      = hop_take || rpl_issue;
    assign m_rp_req_addr       = hop_rd_valid ? hop_rd_addr : issue_addr;
    assign m_rp_req_kind       = hop_rd_valid ? hop_rd_kind : `NB_RKIND_REPLAY;
    assign m_rp_req_mshr_valid = hop_rd_valid && hop_rd_mshr_valid;
    assign m_rp_req_mshr       = hop_rd_valid ? hop_rd_mshr : {`NB_MSHR_W{1'b0}};

    assign hop_resp_valid = live && own2_hop_reg && m_rp_resp_valid;
    assign hop_resp_code  = m_rp_resp_code;
    assign hop_resp_mshr  = m_rp_resp_mshr;
    assign hop_resp_data  = m_rp_resp_data;

    // late result, head-op results first
    assign m_late_valid   = live && (hop_late_valid || (state_reg == ST_LATE));
    assign m_late_tag     = hop_late_valid ? hop_late_tag : rpl_tag_reg;
    assign m_late_data    = hop_late_valid ? hop_late_data : late_data_reg;
    assign m_squash_valid = squash_fire;
    assign m_squash_tag   = rpl_tag_reg;

    // training and counters
    assign train_valid      = squash_fire && rpl_unres_reg;
    assign train_load_ssit  = rpl_ssit_reg;
    assign train_store_ssit = rpl_unres_ssit_reg;

    assign cnt_replay       = rpl_issue && first_req_reg;
    assign cnt_squash_unres = squash_fire && rpl_unres_reg && !rpl_epoch_cause_reg;
    assign cnt_squash_epoch = squash_fire && !rpl_unres_reg && rpl_epoch_cause_reg;
    assign cnt_squash_both  = squash_fire && rpl_unres_reg && rpl_epoch_cause_reg;
    assign cnt_squash_other = squash_fire && !rpl_unres_reg && !rpl_epoch_cause_reg;

endmodule
