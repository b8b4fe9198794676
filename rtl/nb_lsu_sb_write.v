// ============================================================================
// nb_lsu_sb_write.v : store buffer line-write selection and responses
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_sb_write #(
    parameter SB_ENTRIES = 8,
    parameter IDX_W      = 3
) (
    input wire clk,
    input wire rst,
    input wire mode,

    // entry status and fields
    input wire [                 SB_ENTRIES-1:0] needs_send_vec,
    input wire [                 SB_ENTRIES-1:0] dep_clear_vec,
    input wire [                 SB_ENTRIES-1:0] flight_vec,
    input wire [                 SB_ENTRIES-1:0] resend_vec,
    input wire [                 SB_ENTRIES-1:0] blocker_vec,
    input wire [                 SB_ENTRIES-1:0] io,
    input wire [      SB_ENTRIES*SB_ENTRIES-1:0] older,
    input wire [      SB_ENTRIES*`NB_LINE_W-1:0] line,
    input wire [SB_ENTRIES*8*`NB_LINE_BYTES-1:0] data,
    input wire [  SB_ENTRIES*`NB_LINE_BYTES-1:0] mask,

    // drain insert and merge
    input wire [      `NB_LINE_W-1:0] drn_line,
    input wire [8*`NB_LINE_BYTES-1:0] drn_line_data,
    input wire [  `NB_LINE_BYTES-1:0] drn_mask,
    input wire                        kind_io,
    input wire                        do_alloc,
    input wire                        do_merge,
    input wire [      SB_ENTRIES-1:0] merge_vec,
    input wire [           IDX_W-1:0] free_idx,
    input wire [      SB_ENTRIES-1:0] new_dep,

    // head-op write
    input  wire                        head_send,
    input  wire [      `NB_LINE_W-1:0] head_line,
    input  wire [8*`NB_LINE_BYTES-1:0] head_line_data,
    input  wire [  `NB_LINE_BYTES-1:0] head_mask,
    input  wire                        head_ordered,
    input  wire                        head_pending,
    output wire                        head_allow,

    // selected entries and responses
    output reg  [SB_ENTRIES-1:0] select_vec,
    output wire                  select_new,
    output wire                  resp_entry,
    output wire                  resp_head,
    output wire [     IDX_W-1:0] resp_idx,
    output reg  [SB_ENTRIES-1:0] acked_vec,

    // L1D line-write port
    output wire                        m_wr_req_valid,
    output wire [      `NB_LINE_W-1:0] m_wr_req_line,
    output wire [8*`NB_LINE_BYTES-1:0] m_wr_req_data,
    output wire [  `NB_LINE_BYTES-1:0] m_wr_req_mask,
    output wire                        m_wr_req_ordered,
    output wire                        m_wr_req_unlock,
    output wire                        m_wr_req_uncached,
    input  wire                        m_wr_resp_valid,
    input  wire [                 1:0] m_wr_resp_code
);

    localparam DATA_W = 8 * `NB_LINE_BYTES;

    integer             e;
    integer             f;

    // ========================================================================
    // Line-write responses
    // ========================================================================
    reg                 fl1_valid_reg;
    reg                 fl1_head_reg;
    reg     [IDX_W-1:0] fl1_idx_reg;
    reg                 fl2_valid_reg;
    reg                 fl2_head_reg;
    reg     [IDX_W-1:0] fl2_idx_reg;

    wire                resp_done = (m_wr_resp_code == `NB_WRESP_DONE);

    assign resp_entry = m_wr_resp_valid && fl2_valid_reg && !fl2_head_reg;
    assign resp_head  = m_wr_resp_valid && fl2_valid_reg && fl2_head_reg;
    assign resp_idx   = fl2_idx_reg;

    always @* begin
        acked_vec = {SB_ENTRIES{1'b0}};
        if (resp_entry && resp_done) begin
            acked_vec[fl2_idx_reg] = 1'b1;
        end
    end

    // ========================================================================
    // Line-write selection
    // ========================================================================
    wire                  head_recent;

    reg  [SB_ENTRIES-1:0] eligible_vec;

    // In TSO the oldest refused entry is resent only once no write is in
    // flight, because a younger write still in flight may have been refused
    // for order and must follow it again. Entries behind it go right after.
    reg  [SB_ENTRIES-1:0] chain_ok_vec;

    always @* begin
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            chain_ok_vec[e] = !resend_vec[e] || |(flight_vec & older[e*SB_ENTRIES+:SB_ENTRIES]) || ~|flight_vec;
            if (mode == `NB_MODE_TSO) begin
                eligible_vec[e] = needs_send_vec[e] && dep_clear_vec[e] && chain_ok_vec[e] &&
                                  ~|(blocker_vec & older[e*SB_ENTRIES+:SB_ENTRIES]);
            end else begin
                eligible_vec[e] = needs_send_vec[e] && dep_clear_vec[e];
            end
        end
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            select_vec[e] = eligible_vec[e] && !head_pending && !head_recent &&
                            ~|(eligible_vec & older[e*SB_ENTRIES+:SB_ENTRIES]);
        end
    end

    wire select_old = |select_vec;
    wire new_ok = (~|new_dep) && ((mode == `NB_MODE_RVWMO) || ~|blocker_vec);
    wire merge_sel = do_merge && |(merge_vec & select_vec);

    assign select_new = do_alloc && new_ok && !select_old && !head_pending && !head_recent;

    reg [    `NB_LINE_W-1:0] sel_line;
    reg [        DATA_W-1:0] sel_data;
    reg [`NB_LINE_BYTES-1:0] sel_mask;
    reg                      sel_io;
    reg [         IDX_W-1:0] sel_idx;

    always @* begin
        sel_line = {`NB_LINE_W{1'b0}};
        sel_data = {DATA_W{1'b0}};
        sel_mask = {`NB_LINE_BYTES{1'b0}};
        sel_io   = 1'b0;
        sel_idx  = {IDX_W{1'b0}};
        for (e = 0; e < SB_ENTRIES; e = e + 1) begin
            sel_line = sel_line | ({`NB_LINE_W{select_vec[e]}} & line[e*`NB_LINE_W+:`NB_LINE_W]);
            sel_data = sel_data | ({DATA_W{select_vec[e]}} & data[e*DATA_W+:DATA_W]);
            sel_mask = sel_mask | ({`NB_LINE_BYTES{select_vec[e]}} & mask[e*`NB_LINE_BYTES+:`NB_LINE_BYTES]);
            sel_io = sel_io | (select_vec[e] & io[e]);
            sel_idx = sel_idx | ({IDX_W{select_vec[e]}} & e[IDX_W-1:0]);
        end
    end

    // ========================================================================
    // Line-write request register
    // ========================================================================
    reg                      req_valid_reg;
    reg [    `NB_LINE_W-1:0] req_line_reg;
    reg [        DATA_W-1:0] req_data_reg;
    reg [`NB_LINE_BYTES-1:0] req_mask_reg;
    reg                      req_ordered_reg;
    reg                      req_unlock_reg;
    reg                      req_uncached_reg;
    reg                      req_head_reg;

    // A write to a line waits for the cycle after the answer of the previous
    // write to it. Head writes and entry writes are kept that far apart on the
    // port instead of comparing lines, because head writes are rare.
    assign head_allow  = !(req_valid_reg && !req_head_reg) && !(fl1_valid_reg && !fl1_head_reg);
    assign head_recent = (req_valid_reg && req_head_reg) || (fl1_valid_reg && fl1_head_reg);
    reg [IDX_W-1:0] req_idx_reg;

    reg [`NB_LINE_W-1:0] req_line_next;
    reg [DATA_W-1:0] req_data_next;
    reg [`NB_LINE_BYTES-1:0] req_mask_next;
    reg req_ordered_next;
    reg req_uncached_next;
    reg [IDX_W-1:0] req_idx_next;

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

endmodule
