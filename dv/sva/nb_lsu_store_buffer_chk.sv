// ============================================================================
// nb_lsu_store_buffer_chk.sv : store buffer assertions
// ============================================================================

module nb_lsu_store_buffer_chk #(
    parameter int SB_ENTRIES   = 8,
    parameter int LOCK_TIMEOUT = 64,
    parameter int IDX_W        = 3
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  mode,

    input logic                  drn_valid,
    input logic                  drn_ready,
    input logic                  do_merge,
    input logic [SB_ENTRIES-1:0] merge_vec,
    input logic [SB_ENTRIES-1:0] fence_reg,
    input logic [SB_ENTRIES-1:0] young_vec,

    input logic                  m_wr_req_valid,
    input logic                  m_wr_req_ordered,
    input logic                  m_wr_req_unlock,
    input logic                  m_wr_req_uncached,
    input logic                  m_wr_resp_valid,
    input logic [1:0]            m_wr_resp_code,

    input logic                  head_send,
    input logic                  select_new,
    input logic [SB_ENTRIES-1:0] select_vec,
    input logic [SB_ENTRIES-1:0] blocker_vec,
    input logic [SB_ENTRIES-1:0] older_reg [0:SB_ENTRIES-1],
    input logic [2:0]            state_reg [0:SB_ENTRIES-1],
    input logic                  resp_entry,
    input logic [IDX_W-1:0]      fl2_idx_reg,

    input logic                  hop_rd_valid,
    input logic                  hop_rd_ready,
    input logic [1:0]            hop_rd_kind,
    input logic                  hop_resp_valid,
    input logic [1:0]            hop_resp_code
);

    localparam logic [2:0] ST_FREE  = 3'd0;
    localparam logic [2:0] ST_OPEN  = 3'd1;
    localparam logic [2:0] ST_HOLD1 = 3'd3;
    localparam logic [2:0] ST_HOLD2 = 3'd4;

    // ------------------------------------------------------------------------
    // Line-write port
    // ------------------------------------------------------------------------
    // one source per request
    a_one_source : assert property (@(posedge clk) disable iff (rst)
        $onehot0({head_send, select_new, |select_vec}) && $onehot0(select_vec));

    // every response answers the request of two cycles before
    a_resp_accounting : assert property (@(posedge clk) disable iff (rst)
        m_wr_resp_valid |-> $past(m_wr_req_valid, 2));

    a_req_answered : assert property (@(posedge clk) disable iff (rst)
        m_wr_req_valid |-> ##2 m_wr_resp_valid);

    // ordered writes in TSO only, never uncached, never an unlock
    a_ordered_mode : assert property (@(posedge clk) disable iff (rst)
        (m_wr_req_valid && !m_wr_req_unlock && mode == 1'b0) |-> !m_wr_req_ordered);

    a_uncached_unordered : assert property (@(posedge clk) disable iff (rst)
        (m_wr_req_valid && m_wr_req_uncached) |-> !m_wr_req_ordered && !m_wr_req_unlock);

    // an unlock is always done
    a_unlock_done : assert property (@(posedge clk) disable iff (rst)
        (m_wr_req_valid && m_wr_req_unlock) |-> ##2 (m_wr_resp_code == 2'd0));

    // ------------------------------------------------------------------------
    // TSO age order
    // ------------------------------------------------------------------------
    for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_entry
        a_tso_age_order : assert property (@(posedge clk) disable iff (rst)
            (mode && select_vec[e]) |-> ~|(blocker_vec & older_reg[e]));

        // two hold cycles after the acknowledge, then free
        a_hold_two : assert property (@(posedge clk) disable iff (rst)
            (resp_entry && fl2_idx_reg == e && m_wr_resp_code == 2'd0)
            |=> (state_reg[e] == ST_HOLD1) ##1 (state_reg[e] == ST_HOLD2) ##1 (state_reg[e] == ST_FREE));

        // merges only into an open entry that no barrier blocks
        a_merge_open : assert property (@(posedge clk) disable iff (rst)
            (do_merge && merge_vec[e]) |-> (state_reg[e] == ST_OPEN));

        a_merge_barrier : assert property (@(posedge clk) disable iff (rst)
            (do_merge && merge_vec[e] && !mode) |-> !fence_reg[e]);

        a_merge_youngest : assert property (@(posedge clk) disable iff (rst)
            (do_merge && merge_vec[e] && mode) |-> young_vec[e]);
    end

    a_tso_new_order : assert property (@(posedge clk) disable iff (rst)
        (mode && select_new) |-> ~|blocker_vec);

    a_single_merge : assert property (@(posedge clk) disable iff (rst)
        do_merge |-> $onehot(merge_vec));

    // ------------------------------------------------------------------------
    // Drain handshake and reset
    // ------------------------------------------------------------------------
    a_no_ready_in_reset : assert property (@(posedge clk)
        rst |-> !drn_ready);

    a_no_req_after_reset : assert property (@(posedge clk)
        $past(rst) |-> !m_wr_req_valid && !hop_rd_valid);

    // ------------------------------------------------------------------------
    // Lock timer bound
    // ------------------------------------------------------------------------
    // A lock is granted by a locked read hit and released by the next write
    // with unlock, which must be requested within the timeout plus the two
    // cycles that queue it.
    logic        lock_held;
    int unsigned lock_age;
    logic [1:0]  rd_kind_taken;

    always_ff @(posedge clk) begin
        if (rst) begin
            lock_held     <= 1'b0;
            lock_age      <= 0;
            rd_kind_taken <= 2'd0;
        end else begin
            if (hop_rd_valid && hop_rd_ready) begin
                rd_kind_taken <= hop_rd_kind;
            end
            if (hop_resp_valid && hop_resp_code == 2'd0 && rd_kind_taken == 2'd2) begin
                lock_held <= 1'b1;
                lock_age  <= 0;
            end else if (m_wr_req_valid && m_wr_req_unlock) begin
                lock_held <= 1'b0;
            end else if (lock_held) begin
                lock_age <= lock_age + 1;
            end
        end
    end

    a_lock_bound : assert property (@(posedge clk) disable iff (rst)
        lock_held |-> (lock_age <= LOCK_TIMEOUT + 4));  // waits for the port

    a_one_lock : assert property (@(posedge clk) disable iff (rst)
        (hop_rd_valid && hop_rd_kind == 2'd2) |-> !lock_held);

endmodule

bind nb_lsu_store_buffer nb_lsu_store_buffer_chk #(
    .SB_ENTRIES   (SB_ENTRIES),
    .LOCK_TIMEOUT (LOCK_TIMEOUT),
    .IDX_W        (IDX_W)
) u_chk (
    .clk               (clk),
    .rst               (rst),
    .mode              (mode),
    .drn_valid         (drn_valid),
    .drn_ready         (drn_ready),
    .do_merge          (do_merge),
    .merge_vec         (merge_vec),
    .fence_reg         (fence_reg),
    .young_vec         (young_vec),
    .m_wr_req_valid    (m_wr_req_valid),
    .m_wr_req_ordered  (m_wr_req_ordered),
    .m_wr_req_unlock   (m_wr_req_unlock),
    .m_wr_req_uncached (m_wr_req_uncached),
    .m_wr_resp_valid   (m_wr_resp_valid),
    .m_wr_resp_code    (m_wr_resp_code),
    .head_send         (head_send),
    .select_new        (select_new),
    .select_vec        (select_vec),
    .blocker_vec       (blocker_vec),
    .older_reg         (older_reg),
    .state_reg         (state_reg),
    .resp_entry        (resp_entry),
    .fl2_idx_reg       (u_write.fl2_idx_reg),
    .hop_rd_valid      (hop_rd_valid),
    .hop_rd_ready      (hop_rd_ready),
    .hop_rd_kind       (hop_rd_kind),
    .hop_resp_valid    (hop_resp_valid),
    .hop_resp_code     (hop_resp_code)
);
