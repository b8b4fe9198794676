// ============================================================================
// nb_lsu_store_buffer.v : committed store buffer and head operations
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_store_buffer #(
    parameter SB_ENTRIES   = 8,
    parameter LOCK_TIMEOUT = 64,
    parameter RETRY_COUNT  = 32
) (
    input wire clk,
    input wire rst,
    input wire mode,

    // drain from the store queue
    input  wire                      drn_valid,
    output wire                      drn_ready,
    input  wire [    `NB_LINE_W-1:0] drn_line,
    input  wire [`NB_LINE_OFF_W-1:0] drn_off,
    input  wire [`NB_LINE_BYTES-1:0] drn_mask,
    input  wire [      `NB_XLEN-1:0] drn_data,
    input  wire [     `NB_DRN_W-1:0] drn_kind,

    // L1D line-write port
    output wire                        m_wr_req_valid,
    output wire [      `NB_LINE_W-1:0] m_wr_req_line,
    output wire [8*`NB_LINE_BYTES-1:0] m_wr_req_data,
    output wire [  `NB_LINE_BYTES-1:0] m_wr_req_mask,
    output wire                        m_wr_req_ordered,
    output wire                        m_wr_req_unlock,
    output wire                        m_wr_req_uncached,
    input  wire                        m_wr_resp_valid,
    input  wire [                 1:0] m_wr_resp_code,
    input  wire [      `NB_MSHR_W-1:0] m_wr_resp_mshr,

    // L1D events
    input wire                  ev_inv_valid,
    input wire [`NB_LINE_W-1:0] ev_inv_line,
    input wire                  ev_fill_valid,
    input wire [`NB_MSHR_W-1:0] ev_fill_mshr,

    // load searches: line in L2, bytes in L3
    input  wire [                  1:0] lds_valid,
    input  wire [     2*`NB_LINE_W-1:0] lds_line,
    input  wire [              2*3-1:0] lds_dw,
    output wire [2*8*`NB_WIN_BYTES-1:0] lds_data,
    output wire [  2*`NB_WIN_BYTES-1:0] lds_mask,

    // replay search: line in the request cycle, bytes one cycle later
    input  wire                       rps_valid,
    input  wire [     `NB_LINE_W-1:0] rps_line,
    input  wire [                2:0] rps_dw,
    output wire [8*`NB_WIN_BYTES-1:0] rps_data,
    output wire [  `NB_WIN_BYTES-1:0] rps_mask,

    // head entries of the load and store queues
    input wire [ `NB_TAG_W-1:0] head_tag,
    input wire                  lq_hd_valid,
    input wire [ `NB_TAG_W-1:0] lq_hd_tag,
    input wire [  `NB_OP_W-1:0] lq_hd_op,
    input wire [`NB_FUNC_W-1:0] lq_hd_func,
    input wire [`NB_SIZE_W-1:0] lq_hd_size,
    input wire                  lq_hd_signed,
    input wire                  lq_hd_aq,
    input wire                  lq_hd_rl,
    input wire [  `NB_PA_W-1:0] lq_hd_pa,
    input wire                  lq_hd_io,
    input wire                  lq_hd_wait,
    input wire                  lq_hd_fault,
    input wire                  sq_cm_valid,
    input wire [  `NB_OP_W-1:0] sq_cm_op,
    input wire [  `NB_PA_W-1:0] sq_cm_pa,
    input wire [`NB_SIZE_W-1:0] sq_cm_size,
    input wire [  `NB_XLEN-1:0] sq_cm_data,
    input wire                  sq_cm_resolved,
    input wire                  sq_cm_data_ok,
    input wire                  sq_cm_fault,
    input wire                  sq_cm_io,
    input wire                  sq_drained,

    // head-op results
    output wire                       hop_done,
    output wire                       hop_rd_valid,
    input  wire                       hop_rd_ready,
    output wire [       `NB_PA_W-1:0] hop_rd_addr,
    output wire [    `NB_RKIND_W-1:0] hop_rd_kind,
    output wire                       hop_rd_mshr_valid,
    output wire [     `NB_MSHR_W-1:0] hop_rd_mshr,
    input  wire                       hop_resp_valid,
    input  wire [     `NB_RESP_W-1:0] hop_resp_code,
    input  wire [     `NB_MSHR_W-1:0] hop_resp_mshr,
    input  wire [8*`NB_WIN_BYTES-1:0] hop_resp_data,
    output wire                       hop_late_valid,
    output wire [      `NB_TAG_W-1:0] hop_late_tag,
    output wire [       `NB_XLEN-1:0] hop_late_data,

    // status and counters
    output wire empty,
    output wire cnt_sb_full
);

    // ========================================================================
    // Widths and entry states
    // ========================================================================
    localparam IDX_W = (SB_ENTRIES > 1) ? $clog2(SB_ENTRIES) : 1;
    localparam RETRY_W = $clog2(RETRY_COUNT + 1);
    localparam DATA_W = 8 * `NB_LINE_BYTES;
    localparam ST_W = 3;

    localparam [ST_W-1:0] ST_FREE = 3'd0;
    localparam [ST_W-1:0] ST_OPEN = 3'd1;
    localparam [ST_W-1:0] ST_FLIGHT = 3'd2;
    localparam [ST_W-1:0] ST_HOLD1 = 3'd3;
    localparam [ST_W-1:0] ST_HOLD2 = 3'd4;
    localparam [ST_W-1:0] ST_MISS = 3'd5;
    localparam [ST_W-1:0] ST_BUSY = 3'd6;
    localparam [ST_W-1:0] ST_RESEND = 3'd7;

    localparam [RETRY_W-1:0] RETRY_LOAD = RETRY_COUNT[RETRY_W-1:0];

    // ========================================================================
    // Entry storage
    // ========================================================================
    reg     [          ST_W-1:0] state_reg      [0:SB_ENTRIES-1];
    reg     [          ST_W-1:0] state_next     [0:SB_ENTRIES-1];
    reg     [    `NB_LINE_W-1:0] line_reg       [0:SB_ENTRIES-1];
    reg     [        DATA_W-1:0] data_reg       [0:SB_ENTRIES-1];
    reg     [        DATA_W-1:0] data_next      [0:SB_ENTRIES-1];
    reg     [`NB_LINE_BYTES-1:0] mask_reg       [0:SB_ENTRIES-1];
    reg     [`NB_LINE_BYTES-1:0] mask_next      [0:SB_ENTRIES-1];
    reg     [    `NB_MSHR_W-1:0] mshr_reg       [0:SB_ENTRIES-1];
    reg     [    `NB_MSHR_W-1:0] mshr_next      [0:SB_ENTRIES-1];
    reg     [       RETRY_W-1:0] retry_reg      [0:SB_ENTRIES-1];
    reg     [       RETRY_W-1:0] retry_next     [0:SB_ENTRIES-1];
    reg     [    SB_ENTRIES-1:0] older_reg      [0:SB_ENTRIES-1];
    reg     [    SB_ENTRIES-1:0] older_next     [0:SB_ENTRIES-1];
    reg     [    SB_ENTRIES-1:0] dep_reg        [0:SB_ENTRIES-1];
    reg     [    SB_ENTRIES-1:0] dep_next       [0:SB_ENTRIES-1];
    reg     [    SB_ENTRIES-1:0] io_reg;
    reg     [    SB_ENTRIES-1:0] io_next;
    reg     [    SB_ENTRIES-1:0] fence_reg;
    reg     [    SB_ENTRIES-1:0] fence_next;
    reg     [         IDX_W-1:0] young_reg;
    reg                          up_reg;

    // ========================================================================
    // Entry status vectors
    // ========================================================================
    reg     [    SB_ENTRIES-1:0] valid_vec;
    reg     [    SB_ENTRIES-1:0] pending_vec;
    reg     [    SB_ENTRIES-1:0] needs_send_vec;
    reg     [    SB_ENTRIES-1:0] waiting_vec;
    reg     [    SB_ENTRIES-1:0] flight_vec;
    reg     [    SB_ENTRIES-1:0] resend_vec;
    reg     [    SB_ENTRIES-1:0] release_vec;
    reg     [    SB_ENTRIES-1:0] open_vec;
    reg     [    SB_ENTRIES-1:0] line_hit_vec;
    reg     [    SB_ENTRIES-1:0] dep_clear_vec;

    integer                      e;
    integer                      f;

    always @* begin
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            valid_vec[e] = (state_reg[e] != ST_FREE);
            pending_vec[e]    = valid_vec[e] && (state_reg[e] != ST_HOLD1) && (state_reg[e] != ST_HOLD2);
            needs_send_vec[e] = (state_reg[e] == ST_OPEN) || (state_reg[e] == ST_RESEND);
            waiting_vec[e] = (state_reg[e] == ST_MISS) || (state_reg[e] == ST_BUSY);
            flight_vec[e] = (state_reg[e] == ST_FLIGHT);
            resend_vec[e] = (state_reg[e] == ST_RESEND);
            release_vec[e] = (state_reg[e] == ST_HOLD2);
            open_vec[e] = (state_reg[e] == ST_OPEN) && !io_reg[e];
            line_hit_vec[e] = valid_vec[e] && (line_reg[e] == drn_line);
            dep_clear_vec[e] = ~|dep_reg[e];
        end
    end

    // entries a TSO line write must not pass
    wire [SB_ENTRIES-1:0] blocker_vec = needs_send_vec | waiting_vec;

    // ========================================================================
    // Drain insert and merge
    // ========================================================================
    wire                  kind_store = (drn_kind == `NB_DRN_STORE);
    wire                  kind_io = (drn_kind == `NB_DRN_IO);
    wire                  kind_barrier = (drn_kind == `NB_DRN_BARRIER);
    wire                  kind_noop = (drn_kind == `NB_DRN_NOOP);

    reg  [SB_ENTRIES-1:0] young_vec;
    reg  [SB_ENTRIES-1:0] mergeable_vec;
    reg  [SB_ENTRIES-1:0] free_onehot;
    reg  [     IDX_W-1:0] free_idx;

    always @* begin
        young_vec            = {SB_ENTRIES{1'b0}};
        young_vec[young_reg] = 1'b1;
        if (mode == `NB_MODE_TSO) begin
            mergeable_vec = open_vec & young_vec;
        end else begin
            mergeable_vec = open_vec & ~fence_reg;
        end
    end

    // lowest free entry
    always @* begin
        free_onehot = {SB_ENTRIES{1'b0}};
        free_idx    = {IDX_W{1'b0}};
        for (e = SB_ENTRIES - 1; e >= 0; e = e - 1) begin
            if (!valid_vec[e]) begin
                free_onehot    = {SB_ENTRIES{1'b0}};
                free_onehot[e] = 1'b1;
                free_idx       = e[IDX_W-1:0];
            end
        end
    end

    wire [SB_ENTRIES-1:0] merge_vec = line_hit_vec & mergeable_vec;
    wire                  merge_hit = kind_store && |merge_vec;
    wire                  any_free = ~&valid_vec;

    assign drn_ready = up_reg && !rst && (kind_noop || kind_barrier || merge_hit || any_free);

    wire drn_fire = drn_valid && drn_ready;
    wire do_merge = drn_fire && merge_hit;
    wire do_alloc = drn_fire && (kind_io || (kind_store && !merge_hit));
    // an IO store also closes every older entry to merges, so no younger
    // store is performed ahead of it inside an older line write
    wire do_fence = drn_fire && (kind_barrier || kind_io) && (mode == `NB_MODE_RVWMO);

    assign cnt_sb_full = drn_valid && !drn_ready;

    // store bytes placed on the line, byte j from data byte (j - off) mod 8
    function [`NB_XLEN-1:0] rotate_bytes;
        input [`NB_XLEN-1:0] data;
        input [2:0] off;
        reg     [2:0] lane;
        integer       k;
        begin
            for (k = 0; k < 8; k = k + 1) begin
                lane                 = k[2:0] - off;
                rotate_bytes[8*k+:8] = data[8*lane+:8];
            end
        end
    endfunction

    wire [DATA_W-1:0] drn_line_data = {`NB_LINE_BYTES / 8{rotate_bytes(drn_data, drn_off[2:0])}};

    // entries a new store must wait for before its line write
    reg [SB_ENTRIES-1:0] new_dep;

    // Two entries for one line are written in age order in both modes. In TSO
    // this also keeps a younger write of a refused line from clearing the
    // refusal ahead of the older one.
    always @* begin
        if (kind_io) begin
            new_dep = pending_vec;
        end else begin
            new_dep = fence_reg | (line_hit_vec & pending_vec) | (pending_vec & io_reg);
        end
    end

    // ========================================================================
    // Entry fields for line writes and searches
    // ========================================================================
    wire [    SB_ENTRIES*SB_ENTRIES-1:0] older_all;
    wire [    SB_ENTRIES*`NB_LINE_W-1:0] line_all;
    wire [        SB_ENTRIES*DATA_W-1:0] data_all;
    wire [SB_ENTRIES*`NB_LINE_BYTES-1:0] mask_all;

    genvar ge;
    generate
        for (ge = 0; ge < SB_ENTRIES; ge = ge + 1) begin : g_fields
            assign older_all[ge*SB_ENTRIES+:SB_ENTRIES]        = older_reg[ge];
            assign line_all[ge*`NB_LINE_W+:`NB_LINE_W]         = line_reg[ge];
            assign data_all[ge*DATA_W+:DATA_W]                 = data_reg[ge];
            assign mask_all[ge*`NB_LINE_BYTES+:`NB_LINE_BYTES] = mask_reg[ge];
        end
    endgenerate

    // ========================================================================
    // Line writes
    // ========================================================================
    wire head_send;
    wire [`NB_LINE_W-1:0] head_line;
    wire [2:0] head_off;
    wire [`NB_XLEN-1:0] head_data;
    wire [`NB_LINE_BYTES-1:0] head_mask;
    wire head_ordered;
    wire head_idle;
    wire head_allow;
    wire head_pending;

    wire [SB_ENTRIES-1:0] select_vec;
    wire select_new;
    wire resp_entry;
    wire resp_head;
    wire [IDX_W-1:0] resp_idx;
    wire [SB_ENTRIES-1:0] acked_vec;

    wire [DATA_W-1:0] head_line_data = {`NB_LINE_BYTES / 8{rotate_bytes(head_data, head_off)}};

    nb_lsu_sb_write #(
        .SB_ENTRIES(SB_ENTRIES),
        .IDX_W     (IDX_W)
    ) u_write (
        .clk              (clk),
        .rst              (rst),
        .mode             (mode),
        .needs_send_vec   (needs_send_vec),
        .dep_clear_vec    (dep_clear_vec),
        .flight_vec       (flight_vec),
        .resend_vec       (resend_vec),
        .blocker_vec      (blocker_vec),
        .io               (io_reg),
        .older            (older_all),
        .line             (line_all),
        .data             (data_all),
        .mask             (mask_all),
        .drn_line         (drn_line),
        .drn_line_data    (drn_line_data),
        .drn_mask         (drn_mask),
        .kind_io          (kind_io),
        .do_alloc         (do_alloc),
        .do_merge         (do_merge),
        .merge_vec        (merge_vec),
        .free_idx         (free_idx),
        .new_dep          (new_dep),
        .head_send        (head_send),
        .head_line        (head_line),
        .head_line_data   (head_line_data),
        .head_mask        (head_mask),
        .head_ordered     (head_ordered),
        .head_pending     (head_pending),
        .head_allow       (head_allow),
        .select_vec       (select_vec),
        .select_new       (select_new),
        .resp_entry       (resp_entry),
        .resp_head        (resp_head),
        .resp_idx         (resp_idx),
        .acked_vec        (acked_vec),
        .m_wr_req_valid   (m_wr_req_valid),
        .m_wr_req_line    (m_wr_req_line),
        .m_wr_req_data    (m_wr_req_data),
        .m_wr_req_mask    (m_wr_req_mask),
        .m_wr_req_ordered (m_wr_req_ordered),
        .m_wr_req_unlock  (m_wr_req_unlock),
        .m_wr_req_uncached(m_wr_req_uncached),
        .m_wr_resp_valid  (m_wr_resp_valid),
        .m_wr_resp_code   (m_wr_resp_code)
    );


    // ========================================================================
    // Entry next state
    // ========================================================================
    wire [SB_ENTRIES-1:0] alloc_vec = do_alloc ? free_onehot : {SB_ENTRIES{1'b0}};

    always @* begin
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            state_next[e] = state_reg[e];
            data_next[e]  = data_reg[e];
            mask_next[e]  = mask_reg[e];
            mshr_next[e]  = mshr_reg[e];
            retry_next[e] = retry_reg[e];
            older_next[e] = older_reg[e] & ~alloc_vec;
            dep_next[e]   = dep_reg[e] & ~acked_vec;

            case (state_reg[e])
                ST_OPEN, ST_RESEND: begin
                    if (select_vec[e]) begin
                        state_next[e] = ST_FLIGHT;
                    end
                end
                ST_FLIGHT: begin
                    if (resp_entry && (resp_idx == e[IDX_W-1:0])) begin
                        case (m_wr_resp_code)
                            `NB_WRESP_DONE: state_next[e] = ST_HOLD1;
                            `NB_WRESP_MISS: state_next[e] = ST_MISS;
                            `NB_WRESP_BUSY: state_next[e] = ST_BUSY;
                            default:        state_next[e] = ST_RESEND;
                        endcase
                        mshr_next[e]  = m_wr_resp_mshr;
                        retry_next[e] = RETRY_LOAD;
                    end
                end
                ST_HOLD1: state_next[e] = ST_HOLD2;
                ST_HOLD2: state_next[e] = ST_FREE;
                ST_MISS: begin
                    if (ev_fill_valid && (ev_fill_mshr == mshr_reg[e])) begin
                        state_next[e] = ST_RESEND;
                    end
                end
                ST_BUSY: begin
                    retry_next[e] = retry_reg[e] - 1'b1;
                    if (ev_fill_valid || (retry_reg[e] == {RETRY_W{1'b0}})) begin
                        state_next[e] = ST_RESEND;
                    end
                end
                default:  ;
            endcase

            // merge into an open entry
            if (do_merge && merge_vec[e]) begin
                mask_next[e] = mask_reg[e] | drn_mask;
                for (f = 0; f < `NB_LINE_BYTES; f = f + 1) begin
                    if (drn_mask[f]) begin
                        data_next[e][8*f+:8] = drn_line_data[8*f+:8];
                    end
                end
            end

            // new entry, younger than every entry that stays
            if (alloc_vec[e]) begin
                state_next[e] = select_new ? ST_FLIGHT : ST_OPEN;
                data_next[e]  = drn_line_data;
                mask_next[e]  = drn_mask;
                older_next[e] = valid_vec & ~release_vec;
                dep_next[e]   = new_dep & ~acked_vec;
            end
        end

        io_next    = (io_reg & ~alloc_vec) | (kind_io ? alloc_vec : {SB_ENTRIES{1'b0}});
        fence_next = do_fence ? (pending_vec & ~acked_vec) : (fence_reg & ~acked_vec);
    end

    always @(posedge clk) begin
        if (rst) begin
            for (e = 0; e < SB_ENTRIES; e = e + 1) begin
                state_reg[e] <= ST_FREE;
                mshr_reg[e]  <= {`NB_MSHR_W{1'b0}};
                retry_reg[e] <= {RETRY_W{1'b0}};
                older_reg[e] <= {SB_ENTRIES{1'b0}};
                dep_reg[e]   <= {SB_ENTRIES{1'b0}};
            end
            io_reg    <= {SB_ENTRIES{1'b0}};
            fence_reg <= {SB_ENTRIES{1'b0}};
            young_reg <= {IDX_W{1'b0}};
            up_reg    <= 1'b0;
        end else begin
            for (e = 0; e < SB_ENTRIES; e = e + 1) begin
                state_reg[e] <= state_next[e];
                mshr_reg[e]  <= mshr_next[e];
                retry_reg[e] <= retry_next[e];
                older_reg[e] <= older_next[e];
                dep_reg[e]   <= dep_next[e];
            end
            io_reg    <= io_next;
            fence_reg <= fence_next;
            if (do_alloc) begin
                young_reg <= free_idx;
            end
            up_reg <= 1'b1;
        end
    end

    // line data and masks carry no reset
    always @(posedge clk) begin
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            data_reg[e] <= data_next[e];
            mask_reg[e] <= mask_next[e];
            if (alloc_vec[e]) begin
                line_reg[e] <= drn_line;
            end
        end
    end

    // ========================================================================
    // Searches
    // ========================================================================
    nb_lsu_sb_search #(
        .SB_ENTRIES(SB_ENTRIES)
    ) u_search (
        .clk      (clk),
        .rst      (rst),
        .lds_valid(lds_valid),
        .lds_line (lds_line),
        .lds_dw   (lds_dw),
        .lds_data (lds_data),
        .lds_mask (lds_mask),
        .rps_valid(rps_valid),
        .rps_line (rps_line),
        .rps_dw   (rps_dw),
        .rps_data (rps_data),
        .rps_mask (rps_mask),
        .valid_vec(valid_vec),
        .older    (older_all),
        .line     (line_all),
        .data     (data_all),
        .mask     (mask_all)
    );


    // ========================================================================
    // Head operations
    // ========================================================================
    nb_lsu_head_ops #(
        .LOCK_TIMEOUT(LOCK_TIMEOUT)
    ) u_head_ops (
        .clk              (clk),
        .rst              (rst),
        .mode             (mode),
        .sb_drained       (~|valid_vec),
        .ev_inv_valid     (ev_inv_valid),
        .ev_inv_line      (ev_inv_line),
        .ev_fill_valid    (ev_fill_valid),
        .ev_fill_mshr     (ev_fill_mshr),
        .head_tag         (head_tag),
        .lq_hd_valid      (lq_hd_valid),
        .lq_hd_tag        (lq_hd_tag),
        .lq_hd_op         (lq_hd_op),
        .lq_hd_func       (lq_hd_func),
        .lq_hd_size       (lq_hd_size),
        .lq_hd_signed     (lq_hd_signed),
        .lq_hd_pa         (lq_hd_pa),
        .lq_hd_io         (lq_hd_io),
        .lq_hd_wait       (lq_hd_wait),
        .lq_hd_fault      (lq_hd_fault),
        .sq_cm_valid      (sq_cm_valid),
        .sq_cm_pa         (sq_cm_pa),
        .sq_cm_data       (sq_cm_data),
        .sq_cm_resolved   (sq_cm_resolved),
        .sq_cm_data_ok    (sq_cm_data_ok),
        .sq_cm_fault      (sq_cm_fault),
        .sq_drained       (sq_drained),
        .wr_send          (head_send),
        .wr_allow         (head_allow),
        .wr_pending       (head_pending),
        .wr_line          (head_line),
        .wr_off           (head_off),
        .wr_data          (head_data),
        .wr_mask          (head_mask),
        .wr_ordered       (head_ordered),
        .wr_resp_valid    (resp_head),
        .hop_done         (hop_done),
        .hop_rd_valid     (hop_rd_valid),
        .hop_rd_ready     (hop_rd_ready),
        .hop_rd_addr      (hop_rd_addr),
        .hop_rd_kind      (hop_rd_kind),
        .hop_rd_mshr_valid(hop_rd_mshr_valid),
        .hop_rd_mshr      (hop_rd_mshr),
        .hop_resp_valid   (hop_resp_valid),
        .hop_resp_code    (hop_resp_code),
        .hop_resp_mshr    (hop_resp_mshr),
        .hop_resp_data    (hop_resp_data),
        .hop_late_valid   (hop_late_valid),
        .hop_late_tag     (hop_late_tag),
        .hop_late_data    (hop_late_data),
        .idle             (head_idle)
    );

    assign empty = ~|valid_vec && head_idle;

    // ========================================================================
    // Unused inputs
    // ========================================================================
    // The line offset above the doubleword lane is carried by the byte mask,
    // and the head ordering flags and the SQ head fields below are not
    // needed because a head op runs alone after the drain.
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_inputs = &{1'b0, drn_off[5:3], lq_hd_aq, lq_hd_rl, sq_cm_op, sq_cm_size, sq_cm_io};
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
