// ============================================================================
// nb_lsu_replay_filter.v : epoch counters and window filter decision
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_replay_filter #(
    parameter EPOCH_W = `NB_EPOCH_W
) (
    input wire clk,
    input wire rst,

    // configuration
    input wire [`NB_FILTER_W-1:0] filter,
    input wire                    achk_en,

    // L1D events and own replay reads
    input wire                  s_ev_inv_valid,
    input wire [`NB_LINE_W-1:0] s_ev_inv_line,
    input wire                  fill_event,
    input wire                  rpl_taken,
    input wire                  rpl_pending,

    // counters
    output wire [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs,
    output wire [            EPOCH_W-1:0] fill_epoch,
    output wire [            EPOCH_W-1:0] rpl_epoch,
    output wire [        `NB_BUCKETS-1:0] snoop_wrap,
    output wire                           fill_wrap,
    output wire                           rpl_wrap,
    output wire                           any_wrap,
    output wire [       `NB_BUCKET_W-1:0] inv_bucket,

    // window entries at the read pointer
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

    // address check of the unresolved flag
    input wire [3:0] chk_valid,
    input wire [3:0] chk_hit,

    // decision per window entry, with the first entry's causes
    output wire       snoop_changed,
    output wire       fill_changed,
    output wire       older_replayed,
    output wire [3:0] need_replay,
    output wire [3:0] undecided,
    output wire       first_unres,
    output wire [3:0] check_saved
);

    // ========================================================================
    // Local parameters
    // ========================================================================
    localparam BUCKET_W = `NB_BUCKET_W;
    localparam BUCKETS = `NB_BUCKETS;

    localparam [EPOCH_W-1:0] EPOCH_ONE = 1;
    localparam [EPOCH_W-1:0] EPOCH_LAST = {EPOCH_W{1'b1}};

    // ========================================================================
    // Epoch counters
    // ========================================================================
    reg  [BUCKETS*EPOCH_W-1:0] snoop_epochs_reg;
    reg  [        EPOCH_W-1:0] fill_epoch_reg;
    reg  [        EPOCH_W-1:0] rpl_epoch_reg;

    wire [        BUCKETS-1:0] snoop_inc;
    wire                       live;

    // Nothing is counted while in reset
    assign live = !rst;

    // The bucket is taken from page-offset bits only. The upper line bits
    // and the zero byte offset stay unused.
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
            if (fill_event) begin
                fill_epoch_reg <= fill_epoch_reg + EPOCH_ONE;
            end
            if (rpl_taken) begin
                rpl_epoch_reg <= rpl_epoch_reg + EPOCH_ONE;
            end
        end
    end

    // A wrap pulses in the cycle of the increment that returns the counter to zero
    assign fill_wrap = live && fill_event && (fill_epoch_reg == EPOCH_LAST);
    assign rpl_wrap  = rpl_taken && (rpl_epoch_reg == EPOCH_LAST);
    assign any_wrap  = (|snoop_wrap) || fill_wrap || rpl_wrap;

    assign snoop_epochs = snoop_epochs_reg;
    assign fill_epoch   = fill_epoch_reg;
    assign rpl_epoch    = rpl_epoch_reg;

    // ========================================================================
    // Filter decision per window entry
    // ========================================================================
    wire [3:0] reord_eff;
    wire [3:0] unres_eff;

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

            wire snoop_moved;
            wire fill_moved;

            assign snoop_moved = win_wrapped[w] ||
                                      (win_snoop0[w*EPOCH_W+:EPOCH_W] != epoch0) ||
                                      (win_split[w] && (win_snoop1[w*EPOCH_W+:EPOCH_W] != epoch1));
            assign fill_moved = win_wrapped[w] || (win_fill[w*EPOCH_W+:EPOCH_W] != fill_epoch_reg);

            // Reads are taken at compare in program order, so every read
            // counted here belongs to an older load.
            assign rpl_changed = win_wrapped[w] || (win_rpl[w*EPOCH_W+:EPOCH_W] != rpl_epoch_reg);
            assign reord_eff[w] = win_reord[w] || rpl_changed || rpl_pending;

            // With the check on, a flagged load waits for its table lookup
            // and keeps the unresolved term only on a hit or a wrap.
            assign undecided[w]     = achk_en && win_unres[w] && !chk_valid[w];
            assign unres_eff[w]     = win_unres[w] && (!achk_en || win_wrapped[w] || chk_hit[w]);
            assign check_saved[w]   = win_unres[w] && !unres_eff[w];

            assign need_replay[w]   = (filter == `NB_FILTER_ALL) ||
                                      ((filter == `NB_FILTER_NO_REORD) && (reord_eff[w] || unres_eff[w])) ||
                                      ((filter == `NB_FILTER_NUS_NRS) &&
                                       (unres_eff[w] || (reord_eff[w] && snoop_moved))) ||
                                      ((filter == `NB_FILTER_NUS_NRM) &&
                                       (unres_eff[w] || (reord_eff[w] && fill_moved)));

            if (w == 0) begin : g_first
                assign snoop_changed  = snoop_moved;
                assign fill_changed   = fill_moved;
                assign older_replayed = rpl_changed;
                assign first_unres    = unres_eff[w];
            end
        end
    endgenerate

endmodule
