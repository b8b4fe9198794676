// ============================================================================
// nb_lsu_fv_progress.sv : head progress proof harness
// ============================================================================
`include "nb_lsu_defs.vh"

// The load queue is modelled at four entries with three-bit pointers. The
// flags of a load are free when it executes, and its stamps follow the
// epoch counters, so a pass or a replay is chosen as in the design.
module nb_lsu_fv_progress #(
    parameter BOUND      = 11,
    parameter EPOCH_W    = 1,
    parameter ADDR_CHECK = 0,
    parameter LOOKUP     = 2
) (
    input logic clk,

    // configuration and L1D events
    input logic [`NB_FILTER_W-1:0] filter,
    input logic                    inv_valid,
    input logic                    inv_line_bit,
    input logic                    fill_valid,
    input logic                    fill_mshr_bit,

    // ROB and store queue actions
    input logic [2:0] alloc_n,
    input logic       store_alloc,
    input logic [2:0] commit_n,
    input logic       store_drain,
    input logic [3:0] exec,

    // fields of a load as it executes
    input logic [3:0] exec_nocheck,
    input logic [3:0] exec_reord,
    input logic [3:0] exec_unres,
    input logic [3:0] exec_split,
    input logic [3:0] exec_bucket0_bit,
    input logic [3:0] exec_bucket1_bit,

    // load detail and the value compared
    input logic [`NB_SIZE_W-1:0] det_size,
    input logic                  det_signed,
    input logic [           2:0] det_offset,
    input logic                  val_rd_bit
);

    localparam IDX_W = 2;
    localparam PTR_W = 3;
    localparam TAG_W = `NB_TAG_W;
    localparam BKT_W = `NB_BUCKET_W;

    // ========================================================================
    // Data narrowed to the bits that select a path
    // ========================================================================
    // Replay and SB data are zero and the premature value is 0 or 1, so a
    // compare can match or differ. One bit of each line, bucket and MSHR is
    // enough for two of them to meet.
    logic [    `NB_LINE_W-1:0] inv_line;
    logic [    `NB_MSHR_W-1:0] fill_mshr;
    logic [      `NB_XLEN-1:0] val_rd_data;

    assign inv_line    = {{(`NB_LINE_W - 1) {1'b0}}, inv_line_bit};
    assign fill_mshr   = {{(`NB_MSHR_W - 1) {1'b0}}, fill_mshr_bit};
    assign val_rd_data = {{(`NB_XLEN - 1) {1'b0}}, val_rd_bit};

    // ========================================================================
    // Reset in the first cycle
    // ========================================================================
    logic rst;
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;
    assign rst = init;

    // ========================================================================
    // Queue pointers and entries
    // ========================================================================
    logic [PTR_W-1:0] head;
    logic [PTR_W-1:0] tail;
    logic [PTR_W-1:0] sq_head;
    logic [PTR_W-1:0] sq_tail;
    logic [TAG_W-1:0] base_tag;
    logic [      3:0] done;
    logic [PTR_W-1:0] sq_pos [0:3];

    logic [PTR_W-1:0] used;
    logic [PTR_W-1:0] sq_used;
    logic [PTR_W-1:0] rpl_ptr;
    logic [PTR_W-1:0] chk_ptr;
    logic [IDX_W-1:0] rpl_idx;
    logic [IDX_W-1:0] chk_idx;
    logic [IDX_W-1:0] head_idx;
    logic [PTR_W-1:0] checked;
    logic [PTR_W-1:0] rpl_depth;
    logic [PTR_W-1:0] win_room;
    logic [PTR_W-1:0] chk_room;
    logic [      3:0] win_valid;
    logic [      3:0] win_done;

    logic [        3:0] nocheck;
    logic [        3:0] reord;
    logic [        3:0] unres;
    logic [        3:0] split;
    logic [        3:0] wrapped;
    logic [        3:0] bucket0_bit;
    logic [        3:0] bucket1_bit;
    logic [EPOCH_W-1:0] snoop0      [0:3];
    logic [EPOCH_W-1:0] snoop1      [0:3];
    logic [EPOCH_W-1:0] fill_stamp  [0:3];
    logic [EPOCH_W-1:0] rpl_stamp   [0:3];

    logic [          3:0] win_nocheck;
    logic [          3:0] win_reord;
    logic [          3:0] win_unres;
    logic [          3:0] win_wrapped;
    logic [          3:0] win_split;
    logic [4*EPOCH_W-1:0] win_snoop0;
    logic [4*EPOCH_W-1:0] win_snoop1;
    logic [  4*BKT_W-1:0] win_bucket0;
    logic [  4*BKT_W-1:0] win_bucket1;
    logic [4*EPOCH_W-1:0] win_fill;
    logic [4*EPOCH_W-1:0] win_rpl;
    logic [  4*PTR_W-1:0] win_sq_pos;

    assign used      = tail - head;
    assign sq_used   = sq_tail - sq_head;
    assign rpl_idx   = rpl_ptr[IDX_W-1:0];
    assign chk_idx   = chk_ptr[IDX_W-1:0];
    assign head_idx  = head[IDX_W-1:0];
    assign checked   = chk_ptr - head;
    assign rpl_depth = rpl_ptr - head;
    assign win_room  = tail - rpl_ptr;
    assign chk_room  = tail - chk_ptr;

    always_comb begin
        for (int k = 0; k < 4; k++) begin
            logic [IDX_W-1:0] e;
            e = IDX_W'(rpl_idx + k);
            win_valid[k]                   = (k < win_room);
            win_done[k]                    = done[e];
            win_nocheck[k]                 = nocheck[e];
            win_reord[k]                   = reord[e];
            win_unres[k]                   = unres[e];
            win_wrapped[k]                 = wrapped[e];
            win_split[k]                   = split[e];
            win_snoop0[k*EPOCH_W+:EPOCH_W] = snoop0[e];
            win_snoop1[k*EPOCH_W+:EPOCH_W] = snoop1[e];
            win_bucket0[k*BKT_W+:BKT_W]    = {{(BKT_W - 1) {1'b0}}, bucket0_bit[e]};
            win_bucket1[k*BKT_W+:BKT_W]    = {{(BKT_W - 1) {1'b0}}, bucket1_bit[e]};
            win_fill[k*EPOCH_W+:EPOCH_W]   = fill_stamp[e];
            win_rpl[k*EPOCH_W+:EPOCH_W]    = rpl_stamp[e];
            win_sq_pos[k*PTR_W+:PTR_W]     = sq_pos[e];
        end
    end

    // ========================================================================
    // Unit under proof
    // ========================================================================
    logic             flush_valid;
    logic [TAG_W-1:0] flush_tag;
    logic [TAG_W-1:0] head_tag;
    logic [      2:0] ready_n;
    logic             rp_req_valid;
    logic             rp_resp_valid;

    logic [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs;
    logic [            EPOCH_W-1:0] fill_epoch;
    logic [            EPOCH_W-1:0] rpl_epoch;
    logic                           any_wrap;
    logic             squash_valid;
    logic [TAG_W-1:0] squash_tag;
    logic             achk_en;

    assign head_tag = base_tag - 8'd1;
    assign achk_en  = (ADDR_CHECK != 0);
    assign chk_ptr  = u_replay.chk_ptr;

    nb_lsu_replay #(
        .LQ_DEPTH  (4),
        .SQ_DEPTH  (4),
        .EPOCH_W   (EPOCH_W),
        .GRAN_SET_W(3),
        .GRAN_TAG_W(1)
    ) u_replay (
        .clk                (clk),
        .rst                (rst),
        .filter             (filter),
        .achk_en            (achk_en),
        .s_ev_inv_valid     (inv_valid),
        .s_ev_inv_line      (inv_line),
        .s_ev_fill_valid    (fill_valid),
        .s_ev_fill_mshr     (fill_mshr),
        .snoop_epochs       (snoop_epochs),
        .fill_epoch         (fill_epoch),
        .rpl_epoch          (rpl_epoch),
        .snoop_wrap         (),
        .fill_wrap          (),
        .rpl_wrap           (),
        .any_wrap           (any_wrap),
        .drain              (1'b0),
        .drn_fire           (1'b0),
        .drn_writes         (1'b0),
        .drn_line           ('0),
        .drn_mask           ('0),
        .seq_wrap           (),
        .lq_head_ptr        (head),
        .lq_tail_ptr        (tail),
        .sq_head_ptr        (sq_head),
        .head_tag           (head_tag),
        .commit_n           (commit_n),
        .flush_valid        (flush_valid),
        .flush_tag          (flush_tag),
        .rpl_ptr            (rpl_ptr),
        .ready_n            (ready_n),
        .win_valid          (win_valid),
        .win_done           (win_done),
        .win_nocheck        (win_nocheck),
        .win_reord          (win_reord),
        .win_unres          (win_unres),
        .win_wrapped        (win_wrapped),
        .win_split          (win_split),
        .win_snoop0         (win_snoop0),
        .win_snoop1         (win_snoop1),
        .win_bucket0        (win_bucket0),
        .win_bucket1        (win_bucket1),
        .win_fill           (win_fill),
        .win_rpl            (win_rpl),
        .win_sq_pos         (win_sq_pos),
        .win_bound          ('0),
        .win_gran0          ('0),
        .win_gran1          ('0),
        .win_gran1_en       ('0),
        .win_tag0           ('0),
        .win_tag1           ('0),
        .det_tag            (base_tag + TAG_W'(rpl_depth)),
        .det_pa             ({{(`NB_PA_W - 3) {1'b0}}, det_offset}),
        .det_pa_hi          ('0),
        .det_size           (det_size),
        .det_signed         (det_signed),
        .det_sq_pos         (sq_pos[rpl_idx]),
        .det_ssit           ('0),
        .det_unres_ssit     ('0),
        .val_rd_en          (),
        .val_rd_idx         (),
        .val_rd_data        (val_rd_data),
        .sbr_valid          (),
        .sbr_line           (),
        .sbr_dw             (),
        .sbr_data           ('0),
        .sbr_mask           ('0),
        .m_rp_req_valid     (rp_req_valid),
        .m_rp_req_addr      (),
        .m_rp_req_kind      (),
        .m_rp_req_mshr_valid(),
        .m_rp_req_mshr      (),
        .m_rp_resp_valid    (rp_resp_valid),
        .m_rp_resp_code     (`NB_RESP_HIT),
        .m_rp_resp_mshr     ('0),
        .m_rp_resp_data     ('0),
        .hop_rd_valid       (1'b0),
        .hop_rd_ready       (),
        .hop_rd_addr        ('0),
        .hop_rd_kind        ('0),
        .hop_rd_mshr_valid  (1'b0),
        .hop_rd_mshr        ('0),
        .hop_resp_valid     (),
        .hop_resp_code      (),
        .hop_resp_mshr      (),
        .hop_resp_data      (),
        .hop_late_valid     (1'b0),
        .hop_late_tag       ('0),
        .hop_late_data      ('0),
        .m_late_valid       (),
        .m_late_tag         (),
        .m_late_data        (),
        .m_squash_valid     (squash_valid),
        .m_squash_tag       (squash_tag),
        .train_valid        (),
        .train_load_ssit    (),
        .train_store_ssit   (),
        .cnt_replay         (),
        .cnt_squash_unres   (),
        .cnt_squash_epoch   (),
        .cnt_squash_both    (),
        .cnt_squash_other   (),
        .cnt_replay_unres   (),
        .cnt_replay_epoch   (),
        .cnt_check_saved    ()
    );

    // ========================================================================
    // ROB and store queue model
    // ========================================================================
    logic                    squash_last;
    logic [       TAG_W-1:0] squash_last_tag;
    logic [       PTR_W-1:0] flush_at;
    logic [       PTR_W-1:0] alloc_count;
    logic                    store_take;
    logic                    drain_take;
    logic [`NB_FILTER_W-1:0] filter_last;

    // every squash is answered in the next cycle by a flush of all younger ops
    assign flush_valid = squash_last;
    assign flush_at    = PTR_W'(squash_last_tag - base_tag) + 3'd1;
    assign flush_tag   = base_tag + TAG_W'(flush_at);
    assign alloc_count = flush_valid ? 3'd0 : alloc_n;
    assign store_take  = store_alloc && !flush_valid && (sq_used < 3'd4);

    // the SQ head never passes the oldest load
    assign drain_take  = store_drain && (sq_head != sq_tail) &&
                         !((used != 3'd0) && (sq_head == sq_pos[head_idx]));

    always_comb begin
        assume (alloc_n <= 3'd4 - used);
        assume (commit_n <= ready_n);
        assume (!flush_valid || (commit_n <= flush_at));
        assume (rst || (filter == filter_last));
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            squash_last <= 1'b0;
        end else begin
            squash_last <= squash_valid;
        end
        squash_last_tag <= squash_tag;
        filter_last     <= filter;
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            head     <= '0;
            tail     <= '0;
            sq_head  <= '0;
            sq_tail  <= '0;
            base_tag <= '0;
            done     <= '0;
        end else begin
            head     <= head + commit_n;
            base_tag <= base_tag + TAG_W'(commit_n);
            tail     <= flush_valid ? head + flush_at : tail + alloc_count;
            sq_head  <= sq_head + PTR_W'(drain_take);
            if (flush_valid && (flush_at < used)) begin
                sq_tail <= sq_pos[IDX_W'(head_idx + flush_at[IDX_W-1:0])];
            end else begin
                sq_tail <= sq_tail + PTR_W'(store_take);
            end
            for (int i = 0; i < 4; i++) begin
                logic [IDX_W-1:0] head_offset;
                logic [IDX_W-1:0] tail_offset;
                head_offset = IDX_W'(i - head_idx);
                tail_offset = IDX_W'(i - tail[IDX_W-1:0]);
                if ({1'b0, tail_offset} < alloc_count) begin
                    done[i]   <= 1'b0;
                    sq_pos[i] <= sq_tail + PTR_W'(store_take);
                end else if (exec[i] && ({1'b0, head_offset} < used)) begin
                    done[i] <= 1'b1;
                end
            end
        end
    end

    // flags and stamps taken at execution, wrap flag as the load queue keeps it
    always_ff @(posedge clk) begin
        for (int i = 0; i < 4; i++) begin
            logic [BKT_W-1:0] b0;
            logic [BKT_W-1:0] b1;
            b0 = {{(BKT_W - 1) {1'b0}}, exec_bucket0_bit[i]};
            b1 = {{(BKT_W - 1) {1'b0}}, exec_bucket1_bit[i]};
            if (exec[i] && !done[i]) begin
                nocheck[i]     <= exec_nocheck[i];
                reord[i]       <= exec_reord[i];
                unres[i]       <= exec_unres[i];
                split[i]       <= exec_split[i];
                bucket0_bit[i] <= exec_bucket0_bit[i];
                bucket1_bit[i] <= exec_bucket1_bit[i];
                snoop0[i]      <= snoop_epochs[b0*EPOCH_W+:EPOCH_W];
                snoop1[i]      <= snoop_epochs[b1*EPOCH_W+:EPOCH_W];
                fill_stamp[i]  <= fill_epoch;
                rpl_stamp[i]   <= rpl_epoch;
                wrapped[i]     <= any_wrap;
            end else begin
                wrapped[i] <= wrapped[i] || (done[i] && any_wrap);
            end
        end
    end

    // ========================================================================
    // L1D replay port: every request is answered hit two cycles later
    // ========================================================================
    logic req1_valid;
    logic req2_valid;

    assign rp_resp_valid = req2_valid;

    always_ff @(posedge clk) begin
        if (rst) begin
            req1_valid <= 1'b0;
            req2_valid <= 1'b0;
        end else begin
            req1_valid <= rp_req_valid;
            req2_valid <= req1_valid;
        end
    end

    // ========================================================================
    // Property: the entry at chk_ptr passes within BOUND cycles
    // ========================================================================
    // A flagged load sent back by a stop at compare while the address check
    // is on waits LOOKUP cycles more, for a new lookup.
    logic [PTR_W-1:0] chk_last;
    logic [      4:0] wait_count;
    logic             head_ready;
    logic             moved;
    logic             stop_last;
    logic             relook_reg;
    logic             relook;
    logic [      4:0] lookup;

    assign head_ready = (chk_room != 3'd0) && done[chk_idx] && (sq_head == sq_pos[chk_idx]);
    assign moved      = (chk_ptr != chk_last);
    assign relook     = achk_en && (relook_reg || (stop_last && (rpl_ptr == chk_ptr) &&
                                                   win_valid[0] && win_unres[0]));
    assign lookup     = relook ? 5'(LOOKUP) : 5'd0;

    always_ff @(posedge clk) begin
        if (rst) begin
            chk_last   <= '0;
            wait_count <= '0;
            stop_last  <= 1'b0;
            relook_reg <= 1'b0;
        end else begin
            chk_last  <= chk_ptr;
            stop_last <= u_replay.s3_stop;
            if (!head_ready || moved) begin
                wait_count <= head_ready ? 5'd1 : 5'd0;
                relook_reg <= 1'b0;
            end else begin
                if (wait_count != 5'd31) wait_count <= wait_count + 5'd1;
                relook_reg <= relook;
            end
        end
    end

    always_comb begin
        if (!rst) assert (wait_count <= BOUND);
    end

    // ========================================================================
    // Queue invariants
    // ========================================================================
    logic [3:0] in_queue;
    logic [3:0] sq_order;

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic [IDX_W-1:0] head_offset;
            logic [IDX_W-1:0] next;
            logic [PTR_W-1:0] pos_depth;
            logic [PTR_W-1:0] next_depth;
            head_offset = IDX_W'(i - head_idx);
            next        = IDX_W'(i + 1);
            in_queue[i] = ({1'b0, head_offset} < used);
            pos_depth   = sq_pos[i] - sq_head;
            next_depth  = sq_pos[next] - sq_head;

            // store positions lie in the SQ and rise in program order
            sq_order[i] = !in_queue[i] ||
                          ((pos_depth <= sq_used) &&
                           (({1'b0, head_offset} + 3'd1 >= used) || (pos_depth <= next_depth)));
        end
        if (!rst) begin
            assert (used <= 3'd4);
            assert (sq_used <= 3'd4);
            assert (&sq_order);
            assert (PTR_W'(u_replay.chk_reg - head) <= used);
            assert (PTR_W'(u_replay.rd_reg - u_replay.chk_reg) <= chk_room);
        end
    end

    // ========================================================================
    // Replay pipeline invariants
    // ========================================================================
    // Stages from the compare stage back to the request stage
    localparam F_SPLIT = 2 * `NB_SSIT_IDX_W + 2 * `NB_BUCKET_W + 3;
    localparam F_TAG   = F_SPLIT + 2 + `NB_SIZE_W + 3;

    logic [      3:0] st_valid;
    logic [      3:0] st_last;
    logic [      3:0] st_read;
    logic [      3:0] st_split;
    logic [TAG_W-1:0] st_pos  [0:3];
    logic [PTR_W-1:0] chk_off;
    logic [PTR_W-1:0] rd_off;
    logic             busy;
    logic             lo_sent;

    assign chk_off = u_replay.chk_reg - head;
    assign rd_off  = u_replay.rd_reg - head;
    assign busy    = |st_valid;
    assign lo_sent = u_replay.lo_sent_reg;

    always_comb begin
        st_valid = {u_replay.rq_valid_reg, u_replay.s1_valid_reg, u_replay.s2_valid_reg,
                    u_replay.s3_valid_reg};
        st_last  = {u_replay.rq_last_reg, u_replay.s1_last_reg, u_replay.s2_last_reg, 1'b1};
        st_read  = {u_replay.rq_read_reg, u_replay.s1_read_reg, u_replay.s2_read_reg,
                    u_replay.s3_read_reg};
        st_split = {u_replay.rq_info_reg[F_SPLIT], u_replay.s1_info_reg[F_SPLIT],
                    u_replay.s2_info_reg[F_SPLIT], u_replay.s3_info_reg[F_SPLIT]};
        st_pos[0] = u_replay.s3_info_reg[F_TAG+:TAG_W] - base_tag;
        st_pos[1] = u_replay.s2_info_reg[F_TAG+:TAG_W] - base_tag;
        st_pos[2] = u_replay.s1_info_reg[F_TAG+:TAG_W] - base_tag;
        st_pos[3] = u_replay.rq_info_reg[F_TAG+:TAG_W] - base_tag;
    end

    // The loads from chk_ptr up to rpl_ptr are in flight in age order, one
    // per stage. The first line of a split load runs one stage ahead of its
    // second line, and before that it waits in the request stage alone.
    logic             in_flight_ok;
    logic             lines_ok;
    logic [PTR_W-1:0] expect_pos;

    always_comb begin
        in_flight_ok = 1'b1;
        lines_ok     = 1'b1;
        expect_pos   = chk_off;
        for (int x = 0; x < 4; x++) begin
            if (st_valid[x] && st_last[x]) begin
                if (st_pos[x] != TAG_W'(expect_pos)) in_flight_ok = 1'b0;
                expect_pos = expect_pos + 3'd1;
            end
            if (st_valid[x] && !st_last[x]) begin
                if (!st_read[x] || !st_split[x]) lines_ok = 1'b0;
                if (x == 3) begin
                    if (!lo_sent || (st_pos[x] != TAG_W'(rd_off))) lines_ok = 1'b0;
                end else if (!(st_valid[x+1] && st_last[x+1] && st_read[x+1] && st_split[x+1] &&
                               (st_pos[x+1] == st_pos[x]))) begin
                    lines_ok = 1'b0;
                end
            end
            if (st_valid[x] && st_last[x] && st_read[x] && st_split[x]) begin
                if (x < 2) begin
                    if (!u_replay.lo_hit_reg) lines_ok = 1'b0;
                end else if (!(st_valid[x-1] && !st_last[x-1] && (st_pos[x-1] == st_pos[x]))) begin
                    lines_ok = 1'b0;
                end
            end
        end
        if (expect_pos != rd_off) in_flight_ok = 1'b0;
    end

    // Stamps of a checked load run behind their counters unless a wrap was
    // recorded
    logic stamps_ok;
    logic entries_done;

    always_comb begin
        stamps_ok    = 1'b1;
        entries_done = 1'b1;
        for (int i = 0; i < 4; i++) begin
            logic [IDX_W-1:0] head_offset;
            head_offset = IDX_W'(i - head_idx);
            if (in_queue[i] && done[i] && !nocheck[i] && !wrapped[i]) begin
                if (snoop0[i] > snoop_epochs[bucket0_bit[i]*EPOCH_W+:EPOCH_W]) stamps_ok = 1'b0;
                if (snoop1[i] > snoop_epochs[bucket1_bit[i]*EPOCH_W+:EPOCH_W]) stamps_ok = 1'b0;
                if (fill_stamp[i] > fill_epoch) stamps_ok = 1'b0;
                if (rpl_stamp[i] > rpl_epoch) stamps_ok = 1'b0;
            end
            if (in_queue[i] && ({1'b0, head_offset} < rd_off) && !done[i]) entries_done = 1'b0;
        end
    end

    always_comb begin
        if (!rst) begin
            assert (in_flight_ok);
            assert (lines_ok);
            assert (stamps_ok);
            assert (entries_done);
            assert (lo_sent == (u_replay.rq_valid_reg && !u_replay.rq_last_reg));
            assert (!lo_sent || ((rd_off < used) && done[IDX_W'(u_replay.rd_reg)]));

            // every read in flight is answered, and every answer is a hit
            assert (!(u_replay.s1_valid_reg && u_replay.s1_read_reg) || req1_valid);
            assert (!(u_replay.s2_valid_reg && u_replay.s2_read_reg) || req2_valid);
            assert (!(u_replay.s3_valid_reg && u_replay.s3_read_reg) || u_replay.s3_hit_reg);
            assert (u_replay.hold_reg == 2'b00);

            // a mismatch squashes in the next cycle and the flush follows
            assert (!u_replay.late_valid_reg ||
                    (!busy && !squash_last && (rd_off == chk_off) && (chk_off < used) &&
                     (u_replay.late_tag_reg == base_tag + TAG_W'(chk_off))));
            assert (u_replay.wait_flush_reg == squash_last);
            assert (!squash_last ||
                    (!busy && (rd_off == chk_off) && (chk_off <= used) && (chk_off != 3'd0) &&
                     (squash_last_tag == base_tag + TAG_W'(chk_off) - 8'd1)));
        end
    end

    // ========================================================================
    // Wait of the entry at chk_ptr against the steps left
    // ========================================================================
    // A load found at compare to need a read stops at most once, because
    // its read is then sent and every read hits. The cycles counted so far
    // are at most its stage index without a read, that plus six with one,
    // four while it waits to be selected again, five while its first line
    // waits in the request stage and ten while its squash is pending. After
    // a stop that sends a flagged load back with the check on, each bound
    // after the stop grows by the lookup.
    always_comb begin
        if (!rst && head_ready && !moved) begin
            for (int x = 0; x < 4; x++) begin
                if (st_valid[x] && st_last[x] && (st_pos[x] == TAG_W'(chk_off))) begin
                    assert (wait_count <= (st_read[x] ? 5'd9 + lookup : 5'd3) - 5'(x));
                end
            end
            assert (!lo_sent || (rd_off != chk_off) || (wait_count <= 5'd5 + lookup));
            assert (busy || u_replay.late_valid_reg || (wait_count <= 5'd4 + lookup));
            assert (!u_replay.late_valid_reg || (wait_count <= 5'd10 + lookup));
        end
    end

endmodule
