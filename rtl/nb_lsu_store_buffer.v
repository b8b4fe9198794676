// ============================================================================
// nb_lsu_store_buffer.v : committed store buffer and head operations
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_store_buffer #(
    parameter SB_ENTRIES   = 8,
    parameter LOCK_TIMEOUT = 64,
    parameter RETRY_COUNT  = 32
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          mode,

    // drain from the store queue
    input  wire                          drn_valid,
    output wire                          drn_ready,
    input  wire [`NB_LINE_W-1:0]         drn_line,
    input  wire [`NB_LINE_OFF_W-1:0]     drn_off,
    input  wire [`NB_LINE_BYTES-1:0]     drn_mask,
    input  wire [`NB_XLEN-1:0]           drn_data,
    input  wire [`NB_DRN_W-1:0]          drn_kind,

    // L1D line-write port
    output wire                          m_wr_req_valid,
    output wire [`NB_LINE_W-1:0]         m_wr_req_line,
    output wire [8*`NB_LINE_BYTES-1:0]   m_wr_req_data,
    output wire [`NB_LINE_BYTES-1:0]     m_wr_req_mask,
    output wire                          m_wr_req_ordered,
    output wire                          m_wr_req_unlock,
    output wire                          m_wr_req_uncached,
    input  wire                          m_wr_resp_valid,
    input  wire [1:0]                    m_wr_resp_code,
    input  wire [`NB_MSHR_W-1:0]         m_wr_resp_mshr,

    // L1D events
    input  wire                          ev_inv_valid,
    input  wire [`NB_LINE_W-1:0]         ev_inv_line,
    input  wire                          ev_fill_valid,
    input  wire [`NB_MSHR_W-1:0]         ev_fill_mshr,

    // load searches: line in L2, bytes in L3
    input  wire [1:0]                    lds_valid,
    input  wire [2*`NB_LINE_W-1:0]       lds_line,
    input  wire [2*3-1:0]                lds_dw,
    output wire [2*8*`NB_WIN_BYTES-1:0]  lds_data,
    output wire [2*`NB_WIN_BYTES-1:0]    lds_mask,

    // replay search: line in the request cycle, bytes one cycle later
    input  wire                          rps_valid,
    input  wire [`NB_LINE_W-1:0]         rps_line,
    input  wire [2:0]                    rps_dw,
    output wire [8*`NB_WIN_BYTES-1:0]    rps_data,
    output wire [`NB_WIN_BYTES-1:0]      rps_mask,

    // head entries of the load and store queues
    input  wire [`NB_TAG_W-1:0]          head_tag,
    input  wire                          lq_hd_valid,
    input  wire [`NB_TAG_W-1:0]          lq_hd_tag,
    input  wire [`NB_OP_W-1:0]           lq_hd_op,
    input  wire [`NB_FUNC_W-1:0]         lq_hd_func,
    input  wire [`NB_SIZE_W-1:0]         lq_hd_size,
    input  wire                          lq_hd_signed,
    input  wire                          lq_hd_aq,
    input  wire                          lq_hd_rl,
    input  wire [`NB_PA_W-1:0]           lq_hd_pa,
    input  wire                          lq_hd_io,
    input  wire                          lq_hd_wait,
    input  wire                          lq_hd_fault,
    input  wire                          sq_cm_valid,
    input  wire [`NB_OP_W-1:0]           sq_cm_op,
    input  wire [`NB_PA_W-1:0]           sq_cm_pa,
    input  wire [`NB_SIZE_W-1:0]         sq_cm_size,
    input  wire [`NB_XLEN-1:0]           sq_cm_data,
    input  wire                          sq_cm_resolved,
    input  wire                          sq_cm_data_ok,
    input  wire                          sq_cm_fault,
    input  wire                          sq_cm_io,
    input  wire                          sq_drained,

    // head-op results
    output wire                          hop_done,
    output wire                          hop_rd_valid,
    input  wire                          hop_rd_ready,
    output wire [`NB_PA_W-1:0]           hop_rd_addr,
    output wire [`NB_RKIND_W-1:0]        hop_rd_kind,
    output wire                          hop_rd_mshr_valid,
    output wire [`NB_MSHR_W-1:0]         hop_rd_mshr,
    input  wire                          hop_resp_valid,
    input  wire [`NB_RESP_W-1:0]         hop_resp_code,
    input  wire [`NB_MSHR_W-1:0]         hop_resp_mshr,
    input  wire [8*`NB_WIN_BYTES-1:0]    hop_resp_data,
    output wire                          hop_late_valid,
    output wire [`NB_TAG_W-1:0]          hop_late_tag,
    output wire [`NB_XLEN-1:0]           hop_late_data,

    // status and counters
    output wire                          empty,
    output wire                          cnt_sb_full
);

    // ========================================================================
    // Widths and entry states
    // ========================================================================
    localparam IDX_W   = (SB_ENTRIES > 1) ? $clog2(SB_ENTRIES) : 1;
    localparam RETRY_W = $clog2(RETRY_COUNT + 1);
    localparam DATA_W  = 8 * `NB_LINE_BYTES;
    localparam WIN_W   = 8 * `NB_WIN_BYTES;
    localparam ST_W    = 3;
    localparam PORTS   = 3;

    localparam [ST_W-1:0] ST_FREE   = 3'd0;
    localparam [ST_W-1:0] ST_OPEN   = 3'd1;
    localparam [ST_W-1:0] ST_FLIGHT = 3'd2;
    localparam [ST_W-1:0] ST_HOLD1  = 3'd3;
    localparam [ST_W-1:0] ST_HOLD2  = 3'd4;
    localparam [ST_W-1:0] ST_MISS   = 3'd5;
    localparam [ST_W-1:0] ST_BUSY   = 3'd6;
    localparam [ST_W-1:0] ST_RESEND = 3'd7;

    localparam [RETRY_W-1:0] RETRY_LOAD = RETRY_COUNT[RETRY_W-1:0];

    // ========================================================================
    // Entry storage
    // ========================================================================
    reg  [ST_W-1:0]           state_reg  [0:SB_ENTRIES-1];
    reg  [ST_W-1:0]           state_next [0:SB_ENTRIES-1];
    reg  [`NB_LINE_W-1:0]     line_reg   [0:SB_ENTRIES-1];
    reg  [DATA_W-1:0]         data_reg   [0:SB_ENTRIES-1];
    reg  [DATA_W-1:0]         data_next  [0:SB_ENTRIES-1];
    reg  [`NB_LINE_BYTES-1:0] mask_reg   [0:SB_ENTRIES-1];
    reg  [`NB_LINE_BYTES-1:0] mask_next  [0:SB_ENTRIES-1];
    reg  [`NB_MSHR_W-1:0]     mshr_reg   [0:SB_ENTRIES-1];
    reg  [`NB_MSHR_W-1:0]     mshr_next  [0:SB_ENTRIES-1];
    reg  [RETRY_W-1:0]        retry_reg  [0:SB_ENTRIES-1];
    reg  [RETRY_W-1:0]        retry_next [0:SB_ENTRIES-1];
    reg  [SB_ENTRIES-1:0]     older_reg  [0:SB_ENTRIES-1];
    reg  [SB_ENTRIES-1:0]     older_next [0:SB_ENTRIES-1];
    reg  [SB_ENTRIES-1:0]     dep_reg    [0:SB_ENTRIES-1];
    reg  [SB_ENTRIES-1:0]     dep_next   [0:SB_ENTRIES-1];
    reg  [SB_ENTRIES-1:0]     io_reg;
    reg  [SB_ENTRIES-1:0]     io_next;
    reg  [SB_ENTRIES-1:0]     fence_reg;
    reg  [SB_ENTRIES-1:0]     fence_next;
    reg  [IDX_W-1:0]          young_reg;
    reg                       up_reg;

    // ========================================================================
    // Entry status vectors
    // ========================================================================
    reg  [SB_ENTRIES-1:0]     valid_vec;
    reg  [SB_ENTRIES-1:0]     pending_vec;
    reg  [SB_ENTRIES-1:0]     needs_send_vec;
    reg  [SB_ENTRIES-1:0]     waiting_vec;
    reg  [SB_ENTRIES-1:0]     flight_vec;
    reg  [SB_ENTRIES-1:0]     release_vec;
    reg  [SB_ENTRIES-1:0]     open_vec;
    reg  [SB_ENTRIES-1:0]     line_hit_vec;
    reg  [SB_ENTRIES-1:0]     dep_clear_vec;

    integer e;
    integer f;

    always @* begin
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            valid_vec[e]      = (state_reg[e] != ST_FREE);
            pending_vec[e]    = valid_vec[e] && (state_reg[e] != ST_HOLD1) && (state_reg[e] != ST_HOLD2);
            needs_send_vec[e] = (state_reg[e] == ST_OPEN) || (state_reg[e] == ST_RESEND);
            waiting_vec[e]    = (state_reg[e] == ST_MISS) || (state_reg[e] == ST_BUSY);
            flight_vec[e]     = (state_reg[e] == ST_FLIGHT);
            release_vec[e]    = (state_reg[e] == ST_HOLD2);
            open_vec[e]       = (state_reg[e] == ST_OPEN) && !io_reg[e];
            line_hit_vec[e]   = valid_vec[e] && (line_reg[e] == drn_line);
            dep_clear_vec[e]  = ~|dep_reg[e];
        end
    end

    // ========================================================================
    // Drain insert and merge
    // ========================================================================
    wire                      kind_store   = (drn_kind == `NB_DRN_STORE);
    wire                      kind_io      = (drn_kind == `NB_DRN_IO);
    wire                      kind_barrier = (drn_kind == `NB_DRN_BARRIER);
    wire                      kind_noop    = (drn_kind == `NB_DRN_NOOP);

    reg  [SB_ENTRIES-1:0]     young_vec;
    reg  [SB_ENTRIES-1:0]     mergeable_vec;
    reg  [SB_ENTRIES-1:0]     free_onehot;
    reg  [IDX_W-1:0]          free_idx;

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
                free_onehot = {SB_ENTRIES{1'b0}};
                free_onehot[e] = 1'b1;
                free_idx       = e[IDX_W-1:0];
            end
        end
    end

    wire [SB_ENTRIES-1:0]     merge_vec = line_hit_vec & mergeable_vec;
    wire                      merge_hit = kind_store && |merge_vec;
    wire                      any_free  = ~&valid_vec;

    assign drn_ready = up_reg && !rst && (kind_noop || kind_barrier || merge_hit || any_free);

    wire                      drn_fire  = drn_valid && drn_ready;
    wire                      do_merge  = drn_fire && merge_hit;
    wire                      do_alloc  = drn_fire && (kind_io || (kind_store && !merge_hit));
    // an IO store also closes every older entry to merges, so no younger
    // store is performed ahead of it inside an older line write
    wire                      do_fence  = drn_fire && (kind_barrier || kind_io) && (mode == `NB_MODE_RVWMO);

    assign cnt_sb_full = drn_valid && !drn_ready;

    // store bytes placed on the line, byte j from data byte (j - off) mod 8
    function [`NB_XLEN-1:0] rotate_bytes;
        input [`NB_XLEN-1:0] data;
        input [2:0]          off;
        reg   [2:0]          lane;
        integer              k;
        begin
            for (k = 0; k < 8; k = k + 1) begin
                lane                     = k[2:0] - off;
                rotate_bytes[8*k+:8] = data[8*lane+:8];
            end
        end
    endfunction

    wire [DATA_W-1:0]         drn_line_data = {`NB_LINE_BYTES / 8{rotate_bytes(drn_data, drn_off[2:0])}};

    // ========================================================================
    // Line-write responses
    // ========================================================================
    reg                       fl1_valid_reg;
    reg                       fl1_head_reg;
    reg  [IDX_W-1:0]          fl1_idx_reg;
    reg                       fl2_valid_reg;
    reg                       fl2_head_reg;
    reg  [IDX_W-1:0]          fl2_idx_reg;

    wire                      resp_entry = m_wr_resp_valid && fl2_valid_reg && !fl2_head_reg;
    wire                      resp_head  = m_wr_resp_valid && fl2_valid_reg && fl2_head_reg;
    wire                      resp_done  = (m_wr_resp_code == `NB_WRESP_DONE);

    reg  [SB_ENTRIES-1:0]     acked_vec;

    always @* begin
        acked_vec = {SB_ENTRIES{1'b0}};
        if (resp_entry && resp_done) begin
            acked_vec[fl2_idx_reg] = 1'b1;
        end
    end

    // entries a new store must wait for before its line write
    reg  [SB_ENTRIES-1:0]     new_dep;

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
    // Line-write selection
    // ========================================================================
    wire                      head_send;
    wire [`NB_LINE_W-1:0]     head_line;
    wire [2:0]                head_off;
    wire [`NB_XLEN-1:0]       head_data;
    wire [`NB_LINE_BYTES-1:0] head_mask;
    wire                      head_ordered;
    wire                      head_idle;
    wire                      head_allow;
    wire                      head_recent;
    wire                      head_pending;

    reg  [SB_ENTRIES-1:0]     eligible_vec;
    reg  [SB_ENTRIES-1:0]     select_vec;
    wire [SB_ENTRIES-1:0]     blocker_vec = needs_send_vec | waiting_vec;

    // In TSO the oldest refused entry is resent only once no write is in
    // flight, because a younger write still in flight may have been refused
    // for order and must follow it again. Entries behind it go right after.
    reg  [SB_ENTRIES-1:0]     chain_ok_vec;

    always @* begin
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            chain_ok_vec[e] = (state_reg[e] != ST_RESEND) || |(flight_vec & older_reg[e]) || ~|flight_vec;
            if (mode == `NB_MODE_TSO) begin
                eligible_vec[e] = needs_send_vec[e] && dep_clear_vec[e] && chain_ok_vec[e] &&
                                  ~|(blocker_vec & older_reg[e]);
            end else begin
                eligible_vec[e] = needs_send_vec[e] && dep_clear_vec[e];
            end
        end
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            select_vec[e] = eligible_vec[e] && !head_pending && !head_recent &&
                            ~|(eligible_vec & older_reg[e]);
        end
    end

    wire                      select_old = |select_vec;
    wire                      new_ok     = (~|new_dep) && ((mode == `NB_MODE_RVWMO) || ~|blocker_vec);
    wire                      select_new = do_alloc && new_ok && !select_old && !head_pending &&
                                           !head_recent;
    wire                      merge_sel  = do_merge && |(merge_vec & select_vec);

    reg  [`NB_LINE_W-1:0]     sel_line;
    reg  [DATA_W-1:0]         sel_data;
    reg  [`NB_LINE_BYTES-1:0] sel_mask;
    reg                       sel_io;
    reg  [IDX_W-1:0]          sel_idx;

    always @* begin
        sel_line = {`NB_LINE_W{1'b0}};
        sel_data = {DATA_W{1'b0}};
        sel_mask = {`NB_LINE_BYTES{1'b0}};
        sel_io   = 1'b0;
        sel_idx  = {IDX_W{1'b0}};
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            sel_line = sel_line | ({`NB_LINE_W{select_vec[e]}} & line_reg[e]);
            sel_data = sel_data | ({DATA_W{select_vec[e]}} & data_reg[e]);
            sel_mask = sel_mask | ({`NB_LINE_BYTES{select_vec[e]}} & mask_reg[e]);
            sel_io   = sel_io | (select_vec[e] & io_reg[e]);
            sel_idx  = sel_idx | ({IDX_W{select_vec[e]}} & e[IDX_W-1:0]);
        end
    end

    // ========================================================================
    // Line-write request register
    // ========================================================================
    reg                       req_valid_reg;
    reg  [`NB_LINE_W-1:0]     req_line_reg;
    reg  [DATA_W-1:0]         req_data_reg;
    reg  [`NB_LINE_BYTES-1:0] req_mask_reg;
    reg                       req_ordered_reg;
    reg                       req_unlock_reg;
    reg                       req_uncached_reg;
    reg                       req_head_reg;

    // A write to a line waits for the cycle after the answer of the previous
    // write to it. Head writes and entry writes are kept that far apart on the
    // port instead of comparing lines, because head writes are rare.
    assign head_allow  = !(req_valid_reg && !req_head_reg) && !(fl1_valid_reg && !fl1_head_reg);
    assign head_recent = (req_valid_reg && req_head_reg) || (fl1_valid_reg && fl1_head_reg);
    reg  [IDX_W-1:0]          req_idx_reg;

    reg  [`NB_LINE_W-1:0]     req_line_next;
    reg  [DATA_W-1:0]         req_data_next;
    reg  [`NB_LINE_BYTES-1:0] req_mask_next;
    reg                       req_ordered_next;
    reg                       req_uncached_next;
    reg  [IDX_W-1:0]          req_idx_next;

    wire [DATA_W-1:0]         head_line_data = {`NB_LINE_BYTES / 8{rotate_bytes(head_data, head_off)}};
    wire [`NB_LINE_BYTES-1:0] overlay_mask = (select_new || merge_sel) ? drn_mask : {`NB_LINE_BYTES{1'b0}};

    always @* begin
        if (head_send) begin
            req_line_next     = head_line;
            req_data_next     = head_line_data;
            req_mask_next     = head_mask;
            req_ordered_next  = head_ordered;
            req_uncached_next = 1'b0;
            req_idx_next      = {IDX_W{1'b0}};
        end else if (select_new) begin
            req_line_next     = drn_line;
            req_data_next     = drn_line_data;
            req_mask_next     = drn_mask;
            req_ordered_next  = (mode == `NB_MODE_TSO) && !kind_io;
            req_uncached_next = kind_io;
            req_idx_next      = free_idx;
        end else begin
            req_line_next     = sel_line;
            req_data_next     = sel_data;
            req_mask_next     = sel_mask | overlay_mask;
            req_ordered_next  = (mode == `NB_MODE_TSO) && !sel_io;
            req_uncached_next = sel_io;
            req_idx_next      = sel_idx;
            for (f = 0; f < `NB_LINE_BYTES; f = f + 1) begin
                if (overlay_mask[f]) begin
                    req_data_next[8*f+:8] = drn_line_data[8*f+:8];
                end
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            req_valid_reg  <= 1'b0;
            req_unlock_reg <= 1'b0;
            req_head_reg   <= 1'b0;
            fl1_valid_reg  <= 1'b0;
            fl1_head_reg   <= 1'b0;
            fl1_idx_reg    <= {IDX_W{1'b0}};
            fl2_valid_reg  <= 1'b0;
            fl2_head_reg   <= 1'b0;
            fl2_idx_reg    <= {IDX_W{1'b0}};
        end else begin
            req_valid_reg  <= head_send || select_old || select_new;
            // every head-op write releases the lock
            req_unlock_reg <= head_send;
            req_head_reg   <= head_send;
            fl1_valid_reg  <= req_valid_reg;
            fl1_head_reg   <= req_head_reg;
            fl1_idx_reg    <= req_idx_reg;
            fl2_valid_reg  <= fl1_valid_reg;
            fl2_head_reg   <= fl1_head_reg;
            fl2_idx_reg    <= fl1_idx_reg;
        end
    end

    always @(posedge clk) begin
        req_line_reg     <= req_line_next;
        req_data_reg     <= req_data_next;
        req_mask_reg     <= req_mask_next;
        req_ordered_reg  <= req_ordered_next;
        req_uncached_reg <= req_uncached_next;
        req_idx_reg      <= req_idx_next;
    end

    assign m_wr_req_valid    = req_valid_reg;
    assign m_wr_req_line     = req_line_reg;
    assign m_wr_req_data     = req_data_reg;
    assign m_wr_req_mask     = req_mask_reg;
    assign m_wr_req_ordered  = req_ordered_reg;
    assign m_wr_req_unlock   = req_unlock_reg;
    assign m_wr_req_uncached = req_uncached_reg;

    // ========================================================================
    // Entry next state
    // ========================================================================
    wire [SB_ENTRIES-1:0]     alloc_vec = do_alloc ? free_onehot : {SB_ENTRIES{1'b0}};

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
                    if (resp_entry && (fl2_idx_reg == e[IDX_W-1:0])) begin
                        case (m_wr_resp_code)
                            `NB_WRESP_DONE:  state_next[e] = ST_HOLD1;
                            `NB_WRESP_MISS:  state_next[e] = ST_MISS;
                            `NB_WRESP_BUSY:  state_next[e] = ST_BUSY;
                            default:         state_next[e] = ST_RESEND;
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
                default: ;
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
    // Ports 0 and 1 serve the load pipes, port 2 the replay unit. The byte
    // hits of the window are registered in the search cycle, and the data is
    // read in the next cycle from entries that still hold it, even one
    // released in between. A store merged at that edge is also seen by the
    // store queue search of the same load, which then decides those bytes.
    localparam WIN_HITS = `NB_WIN_BYTES * SB_ENTRIES;

    wire [PORTS-1:0]            srch_valid = {rps_valid, lds_valid};
    wire [PORTS*`NB_LINE_W-1:0] srch_line  = {rps_line, lds_line};
    wire [PORTS*3-1:0]          srch_dw    = {rps_dw, lds_dw};

    reg  [SB_ENTRIES-1:0]       match_vec [0:PORTS-1];
    reg  [WIN_HITS-1:0]         hit_next  [0:PORTS-1];
    reg  [WIN_HITS-1:0]         hit_reg   [0:PORTS-1];
    reg  [2:0]                  dw_reg    [0:PORTS-1];
    reg  [6:0]                  win_byte;
    wire [WIN_W-1:0]            win_data  [0:PORTS-1];
    wire [`NB_WIN_BYTES-1:0]    win_mask  [0:PORTS-1];

    integer p;
    integer k;

    always @* begin
        for (p = 0; p < PORTS; p = p + 1) begin
            for (e = 0; e < SB_ENTRIES; e = e + 1) begin
                match_vec[p][e] = srch_valid[p] && valid_vec[e] &&
                                  (line_reg[e] == srch_line[p*`NB_LINE_W+:`NB_LINE_W]);
            end
            for (k = 0; k < `NB_WIN_BYTES; k = k + 1) begin
                // bytes past the end of the line never hit
                win_byte = {1'b0, srch_dw[p*3+:3], 3'b000} + k[6:0];
                for (e = 0; e < SB_ENTRIES; e = e + 1) begin
                    hit_next[p][k*SB_ENTRIES+e] = match_vec[p][e] && !win_byte[6] && mask_reg[e][win_byte[5:0]];
                end
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            for (p = 0; p < PORTS; p = p + 1) begin
                hit_reg[p] <= {WIN_HITS{1'b0}};
                dw_reg[p]  <= 3'd0;
            end
        end else begin
            for (p = 0; p < PORTS; p = p + 1) begin
                hit_reg[p] <= hit_next[p];
                dw_reg[p]  <= srch_dw[p*3+:3];
            end
        end
    end

    genvar gp;
    genvar gk;
    generate
        for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
            for (gk = 0; gk < `NB_WIN_BYTES; gk = gk + 1) begin : g_byte
                localparam [5:0] WIN_BYTE = gk;

                // wraps past the end of the line, where no byte hits
                wire [SB_ENTRIES-1:0] hit_vec   = hit_reg[gp][gk*SB_ENTRIES+:SB_ENTRIES];
                wire [5:0]            line_byte = {dw_reg[gp], 3'b000} + WIN_BYTE;
                reg  [SB_ENTRIES-1:0] pick_vec;
                reg  [7:0]            byte_data;
                integer               n;
                integer               m;

                always @* begin
                    byte_data = 8'd0;
                    for (n = 0; n < SB_ENTRIES; n = n + 1) begin
                        // youngest holder: no younger entry holds the byte
                        pick_vec[n] = hit_vec[n];
                        for (m = 0; m < SB_ENTRIES; m = m + 1) begin
                            if (hit_vec[m] && older_reg[m][n]) begin
                                pick_vec[n] = 1'b0;
                            end
                        end
                        byte_data = byte_data | ({8{pick_vec[n]}} & data_reg[n][8*line_byte+:8]);
                    end
                end

                assign win_data[gp][8*gk+:8] = byte_data;
                assign win_mask[gp][gk]      = |hit_vec;
            end
        end
    endgenerate

    assign lds_data = {win_data[1], win_data[0]};
    assign lds_mask = {win_mask[1], win_mask[0]};
    assign rps_data = win_data[2];
    assign rps_mask = win_mask[2];

    // ========================================================================
    // Head operations
    // ========================================================================
    nb_lsu_head_ops #(
        .LOCK_TIMEOUT (LOCK_TIMEOUT)
    ) u_head_ops (
        .clk               (clk),
        .rst               (rst),
        .mode              (mode),
        .sb_drained        (~|valid_vec),
        .ev_inv_valid      (ev_inv_valid),
        .ev_inv_line       (ev_inv_line),
        .ev_fill_valid     (ev_fill_valid),
        .ev_fill_mshr      (ev_fill_mshr),
        .head_tag          (head_tag),
        .lq_hd_valid       (lq_hd_valid),
        .lq_hd_tag         (lq_hd_tag),
        .lq_hd_op          (lq_hd_op),
        .lq_hd_func        (lq_hd_func),
        .lq_hd_size        (lq_hd_size),
        .lq_hd_signed      (lq_hd_signed),
        .lq_hd_pa          (lq_hd_pa),
        .lq_hd_io          (lq_hd_io),
        .lq_hd_wait        (lq_hd_wait),
        .lq_hd_fault       (lq_hd_fault),
        .sq_cm_valid       (sq_cm_valid),
        .sq_cm_pa          (sq_cm_pa),
        .sq_cm_data        (sq_cm_data),
        .sq_cm_resolved    (sq_cm_resolved),
        .sq_cm_data_ok     (sq_cm_data_ok),
        .sq_cm_fault       (sq_cm_fault),
        .sq_drained        (sq_drained),
        .wr_send           (head_send),
        .wr_allow          (head_allow),
        .wr_pending        (head_pending),
        .wr_line           (head_line),
        .wr_off            (head_off),
        .wr_data           (head_data),
        .wr_mask           (head_mask),
        .wr_ordered        (head_ordered),
        .wr_resp_valid     (resp_head),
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
        .idle              (head_idle)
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
