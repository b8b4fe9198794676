// ============================================================================
// nb_lsu_fv_replay.sv : replay unit proof harness with shadow queue
// ============================================================================
`include "nb_lsu_defs.vh"

// The load queue is modelled here at four entries, so pointer arithmetic is
// plain modulo-eight arithmetic on three-bit pointers.
module nb_lsu_fv_replay #(
    parameter ADDR_CHECK = 0,
    parameter EPOCH_W    = 1,
    parameter SEQ_W      = 3,
    parameter GRAN_SET_W = 3,
    parameter GRAN_TAG_W = 3
) (
    input logic clk,

    // configuration and L1D events
    input logic [`NB_FILTER_W-1:0] filter,
    input logic                    achk_bit,
    input logic                    inv_valid,
    input logic                    inv_line_bit,
    input logic                    fill_valid,
    input logic                    fill_mshr_bit,

    // ROB and store queue actions
    input logic [2:0] alloc_n,
    input logic       alloc_fence,
    input logic       store_alloc,
    input logic [7:0] store_addr,
    input logic [1:0] store_size,
    input logic [3:0] store_resolve,
    input logic [2:0] commit_n,
    input logic       flush_req,
    input logic [2:0] flush_at,
    input logic       store_drain,

    // load execution, one set of fields per entry
    input logic [                 3:0] exec,
    input logic [                 3:0] exec_nocheck,
    input logic [                 3:0] exec_reord,
    input logic [                 3:0] exec_unres,
    input logic [                 3:0] exec_bucket0_bit,
    input logic [                 3:0] exec_bucket1_bit,
    input logic [                31:0] exec_pa_low,
    input logic [    4*`NB_SIZE_W-1:0] alloc_size,
    input logic [                 3:0] alloc_signed,

    // data paths the proof leaves free
    input logic                          val_rd_bit,
    input logic [       `NB_RESP_W-1:0] resp_code,
    input logic                          resp_mshr_bit,

    // head-op traffic
    input logic                   hop_rd_valid,
    input logic [`NB_RKIND_W-1:0] hop_rd_kind,
    input logic                   hop_rd_mshr_valid,
    input logic [ `NB_MSHR_W-1:0] hop_rd_mshr,
    input logic                   hop_late_valid,
    input logic [  `NB_TAG_W-1:0] hop_late_tag
);

    localparam LQ_DEPTH = 4;
    localparam SQ_DEPTH = 4;
    localparam IDX_W = 2;
    localparam PTR_W = 3;
    localparam TAG_W = `NB_TAG_W;
    localparam BKT_W = `NB_BUCKET_W;
    localparam PA_W = `NB_PA_W;
    localparam LINE_W = `NB_LINE_W;
    localparam OFF_W = `NB_LINE_OFF_W;

    // ========================================================================
    // Data the proof leaves free, narrowed to the bits that matter
    // ========================================================================
    // Values only decide match or mismatch, and one bit of each bucket,
    // MSHR and line is enough for two of them to meet, so the rest is tied
    // off to help the solver.
    logic [    `NB_LINE_W-1:0] inv_line;
    logic [    `NB_MSHR_W-1:0] fill_mshr;
    logic [    `NB_MSHR_W-1:0] resp_mshr;
    logic [4*`NB_BUCKET_W-1:0] exec_bucket0;
    logic [4*`NB_BUCKET_W-1:0] exec_bucket1;
    logic [      `NB_XLEN-1:0] val_rd_data;

    assign inv_line    = {{(`NB_LINE_W - 1) {1'b0}}, inv_line_bit};
    assign fill_mshr   = {{(`NB_MSHR_W - 1) {1'b0}}, fill_mshr_bit};
    assign resp_mshr   = {{(`NB_MSHR_W - 1) {1'b0}}, resp_mshr_bit};
    assign val_rd_data = {{(`NB_XLEN - 1) {1'b0}}, val_rd_bit};

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            exec_bucket0[i*`NB_BUCKET_W+:`NB_BUCKET_W] = {{(BKT_W - 1) {1'b0}}, exec_bucket0_bit[i]};
            exec_bucket1[i*`NB_BUCKET_W+:`NB_BUCKET_W] = {{(BKT_W - 1) {1'b0}}, exec_bucket1_bit[i]};
        end
    end

    // ========================================================================
    // Reset in the first cycle
    // ========================================================================
    logic rst;
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;
    assign rst = init;

    // ========================================================================
    // Load and store queue pointers
    // ========================================================================
    logic [PTR_W-1:0] head;
    logic [PTR_W-1:0] tail;
    logic [PTR_W-1:0] sq_head;
    logic [PTR_W-1:0] sq_tail;
    logic [TAG_W-1:0] base_tag;
    logic [PTR_W-1:0] used;
    logic [PTR_W-1:0] sq_used;
    logic [PTR_W-1:0] rpl_ptr;
    logic [PTR_W-1:0] chk_ptr;
    logic [PTR_W-1:0] checked;
    logic [PTR_W-1:0] rpl_depth;
    logic [PTR_W-1:0] win_room;
    logic [PTR_W-1:0] chk_room;

    assign used      = tail - head;
    assign sq_used   = sq_tail - sq_head;
    assign checked   = chk_ptr - head;
    assign rpl_depth = rpl_ptr - head;
    assign win_room  = tail - rpl_ptr;
    assign chk_room  = tail - chk_ptr;

    // ========================================================================
    // Entry state
    // ========================================================================
    logic [        3:0] in_queue;
    logic [IDX_W-1:0]   head_offset [0:3];
    logic [        3:0] gen;
    logic [        3:0] done;
    logic [        3:0] nocheck;
    logic [        3:0] reord;
    logic [        3:0] unres;
    logic [        3:0] wrapped;
    logic [        3:0] split;
    logic [EPOCH_W-1:0] snoop0      [0:3];
    logic [EPOCH_W-1:0] snoop1      [0:3];
    logic [  BKT_W-1:0] bucket0     [0:3];
    logic [  BKT_W-1:0] bucket1     [0:3];
    logic [EPOCH_W-1:0] fill_stamp  [0:3];
    logic [EPOCH_W-1:0] rpl_stamp   [0:3];
    logic [  PTR_W-1:0] sq_pos      [0:3];
    logic [   PA_W-1:0] pa          [0:3];
    logic [        1:0] size        [0:3];
    logic [        3:0] sign;
    logic [        3:0] fence;

    // address check fields, and the dangerous stores found at the search
    logic [     PTR_W-1:0] bound          [0:3];
    logic [GRAN_SET_W-1:0] gran0_idx      [0:3];
    logic [GRAN_SET_W-1:0] gran1_idx      [0:3];
    logic [GRAN_TAG_W-1:0] gran0_tag      [0:3];
    logic [GRAN_TAG_W-1:0] gran1_tag      [0:3];
    logic [           3:0] gran1_en;
    logic [           3:0] danger;
    logic [           3:0] danger_left    [0:3];
    logic [           3:0] danger_gran    [0:3];
    logic [           3:0] danger_out;
    logic [           3:0] danger_out_gran;
    logic [           3:0] danger_out_seen;
    logic [           3:0] danger_out_gran_hi;
    logic [           3:0] sq_resolved;
    logic [           3:0] srch_go;
    logic [           3:0] exec_hit;

    // shadow: events since execution and replay answers
    logic [        3:0] snoop_seen;
    logic [        3:0] fill_seen;
    logic [        3:0] rpl_seen;
    logic [        3:0] got_lo;
    logic [        3:0] got_hi;

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            head_offset[i] = IDX_W'(i - head[IDX_W-1:0]);
            in_queue[i]    = ({1'b0, head_offset[i]} < used);
        end
    end

    // ========================================================================
    // Unit under proof
    // ========================================================================
    logic [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs;
    logic [            EPOCH_W-1:0] fill_epoch;
    logic [            EPOCH_W-1:0] rpl_epoch;
    logic                           any_wrap;
    logic                           flush_valid;
    logic [              TAG_W-1:0] flush_tag;
    logic [              TAG_W-1:0] head_tag;

    logic [                    3:0] win_valid;
    logic [                    3:0] win_done;
    logic [                    3:0] win_nocheck;
    logic [                    3:0] win_reord;
    logic [                    3:0] win_unres;
    logic [                    3:0] win_wrapped;
    logic [                    3:0] win_split;
    logic [          4*EPOCH_W-1:0] win_snoop0;
    logic [          4*EPOCH_W-1:0] win_snoop1;
    logic [            4*BKT_W-1:0] win_bucket0;
    logic [            4*BKT_W-1:0] win_bucket1;
    logic [          4*EPOCH_W-1:0] win_fill;
    logic [          4*EPOCH_W-1:0] win_rpl;
    logic [           4*PTR_W-1:0] win_sq_pos;
    logic [           4*PTR_W-1:0] win_bound;
    logic [      4*GRAN_SET_W-1:0] win_gran0;
    logic [      4*GRAN_SET_W-1:0] win_gran1;
    logic [      4*GRAN_TAG_W-1:0] win_tag0;
    logic [      4*GRAN_TAG_W-1:0] win_tag1;
    logic [                   3:0] win_gran1_en;
    logic                          achk_en;
    logic                          seq_wrap;
    logic                          wrap_now;
    logic                          drain;
    logic                          drn_fire;
    logic                          drn_writes;
    logic [        `NB_LINE_W-1:0] drn_line;
    logic [    `NB_LINE_BYTES-1:0] drn_mask;
    logic [              IDX_W-1:0] rpl_idx;
    logic [              IDX_W-1:0] chk_idx;
    logic [                    2:0] ready_n;

    logic                           rp_req_valid;
    logic [               PA_W-1:0] rp_req_addr;
    logic                           rp_resp_valid;
    logic                           hop_rd_ready;
    logic                           squash_valid;
    logic [              TAG_W-1:0] squash_tag;

    assign rpl_idx  = rpl_ptr[IDX_W-1:0];
    assign chk_idx  = chk_ptr[IDX_W-1:0];
    assign chk_ptr  = u_replay.chk_ptr;
    assign head_tag = base_tag - 8'd1;

    always_comb begin
        for (int k = 0; k < 4; k++) begin
            int unsigned e;
            e = (rpl_idx + k) % 4;
            win_valid[k]                  = (k < win_room);
            win_done[k]                   = done[e];
            win_nocheck[k]                = nocheck[e];
            win_reord[k]                  = reord[e];
            win_unres[k]                  = unres[e];
            win_wrapped[k]                = wrapped[e];
            win_split[k]                  = split[e];
            win_snoop0[k*EPOCH_W+:EPOCH_W] = snoop0[e];
            win_snoop1[k*EPOCH_W+:EPOCH_W] = snoop1[e];
            win_bucket0[k*BKT_W+:BKT_W]   = bucket0[e];
            win_bucket1[k*BKT_W+:BKT_W]   = bucket1[e];
            win_fill[k*EPOCH_W+:EPOCH_W]  = fill_stamp[e];
            win_rpl[k*EPOCH_W+:EPOCH_W]   = rpl_stamp[e];
            win_sq_pos[k*PTR_W+:PTR_W]    = sq_pos[e];
            win_bound[k*PTR_W+:PTR_W]     = bound[e];
            win_gran0[k*GRAN_SET_W+:GRAN_SET_W] = gran0_idx[e];
            win_gran1[k*GRAN_SET_W+:GRAN_SET_W] = gran1_idx[e];
            win_tag0[k*GRAN_TAG_W+:GRAN_TAG_W] = gran0_tag[e];
            win_tag1[k*GRAN_TAG_W+:GRAN_TAG_W] = gran1_tag[e];
            win_gran1_en[k]               = gran1_en[e];
        end
    end

    nb_lsu_replay #(
        .LQ_DEPTH  (LQ_DEPTH),
        .SQ_DEPTH  (SQ_DEPTH),
        .EPOCH_W   (EPOCH_W),
        .SEQ_W     (SEQ_W),
        .GRAN_SET_W(GRAN_SET_W),
        .GRAN_TAG_W(GRAN_TAG_W)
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
        .drain              (drain),
        .drn_fire           (drn_fire),
        .drn_writes         (drn_writes),
        .drn_line           (drn_line),
        .drn_mask           (drn_mask),
        .seq_wrap           (seq_wrap),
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
        .win_bound          (win_bound),
        .win_gran0          (win_gran0),
        .win_gran1          (win_gran1),
        .win_gran1_en       (win_gran1_en),
        .win_tag0           (win_tag0),
        .win_tag1           (win_tag1),
        .det_tag            (base_tag + TAG_W'(rpl_depth)),
        .det_pa             (pa[rpl_idx]),
        .det_pa_hi          (pa[rpl_idx][PA_W-1:OFF_W] + 1'b1),
        .det_size           (size[rpl_idx]),
        .det_signed         (sign[rpl_idx]),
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
        .m_rp_req_addr      (rp_req_addr),
        .m_rp_req_kind      (),
        .m_rp_req_mshr_valid(),
        .m_rp_req_mshr      (),
        .m_rp_resp_valid    (rp_resp_valid),
        .m_rp_resp_code     (resp_code),
        .m_rp_resp_mshr     (resp_mshr),
        .m_rp_resp_data     ('0),
        .hop_rd_valid       (hop_rd_valid),
        .hop_rd_ready       (hop_rd_ready),
        .hop_rd_addr        ('0),
        .hop_rd_kind        (hop_rd_kind),
        .hop_rd_mshr_valid  (hop_rd_mshr_valid),
        .hop_rd_mshr        (hop_rd_mshr),
        .hop_resp_valid     (),
        .hop_resp_code      (),
        .hop_resp_mshr      (),
        .hop_resp_data      (),
        .hop_late_valid     (hop_late_valid),
        .hop_late_tag       (hop_late_tag),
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

    // The check is off in the proof of the rule as the requirements word it,
    // and free in every cycle in the proof of the checked rule.
    assign achk_en  = ADDR_CHECK ? achk_bit : 1'b0;
    assign wrap_now = any_wrap || seq_wrap;

    // ========================================================================
    // ROB and store queue rules
    // ========================================================================
    logic             squash_pending;
    logic [TAG_W-1:0] squash_pending_tag;
    logic [PTR_W-1:0] squash_offset;
    logic             squash_answered;
    logic [PTR_W-1:0] alloc_count;
    logic [PTR_W-1:0] commit_count;
    logic             store_take;
    logic             drain_take;

    assign flush_valid   = flush_req;
    assign squash_offset = PTR_W'(squash_pending_tag - base_tag);
    assign flush_tag     = base_tag + TAG_W'(flush_at);
    assign alloc_count   = flush_valid ? 3'd0 : alloc_n;
    assign commit_count  = commit_n;
    assign store_take    = store_alloc && !flush_valid && !alloc_fence && (sq_used < 3'd4);

    // A flush that removes the tag after the squashed load, or an LQ with no
    // younger entry, ends the wait. A younger branch flush keeps it.
    assign squash_answered = (flush_valid && (flush_at <= squash_offset + 3'd1)) ||
                             (used == squash_offset + 3'd1);

    // the oldest load bounds the store queue head
    assign drain_take    = store_drain && (sq_head != sq_tail) && sq_resolved[sq_head[IDX_W-1:0]] &&
                           !((used != 3'd0) && (sq_head == sq_pos[head[IDX_W-1:0]]));

    always_comb begin
        assume (alloc_n <= 3'd4);
        assume ($countones(exec) <= 2);
        assume (alloc_n <= 3'd4 - used);
        assume (commit_n <= checked);
        assume (!flush_valid || (flush_at <= used));

        // a FENCE.TSO is allocated alone and takes an SQ entry of its own
        assume (!alloc_fence || (flush_valid || ((alloc_n == 3'd1) && (sq_used < 3'd4))));

        assume (!(flush_valid && (commit_n != 3'd0)) || (flush_at >= commit_n));

        // ops done at the head, FENCE.TSO among them, execute only there,
        // and a load executes only when its search lets it
        for (int i = 0; i < 4; i++) begin
            assume (!(exec[i] && fence[i] && in_queue[i] && !done[i]) ||
                    ((head_offset[i] == 2'd0) && exec_nocheck[i]));
            assume (!(exec[i] && in_queue[i] && !done[i]) || srch_go[i]);
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            squash_pending <= 1'b0;
        end else begin
            if (squash_valid) begin
                squash_pending     <= 1'b1;
                squash_pending_tag <= squash_tag;
            end else if (squash_answered) begin
                squash_pending <= 1'b0;
            end
        end
    end

    // ========================================================================
    // Store queue model
    // ========================================================================
    // A store's address is fixed at allocation and is seen by a search only
    // once the store resolves. A FENCE.TSO entry is resolved and writes
    // nothing.
    logic [      3:0] sq_fence;
    logic [      7:0] sq_addr     [0:3];
    logic [      1:0] sq_size     [0:3];
    logic [SEQ_W-1:0] sq_num      [0:3];
    logic [      3:0] sq_numbered;
    logic             drain_second;
    logic [IDX_W-1:0] sq_head_idx;
    logic [      8:0] head_first;
    logic [      8:0] head_last;
    logic             head_split;
    logic [SEQ_W-1:0] seq;

    function automatic logic [8:0] last_byte(input logic [7:0] addr, input logic [1:0] sz);
        return {1'b0, addr} + ((9'd1 << sz) - 9'd1);
    endfunction

    // bytes of a load from the start of its first granule
    function automatic logic [15:0] load_bytes(input logic [7:0] addr, input logic [1:0] sz);
        return ((16'd1 << (5'd1 << sz)) - 16'd1) << addr[2:0];
    endfunction

    function automatic logic overlaps(input logic [8:0] a_first, input logic [8:0] a_last,
                                      input logic [8:0] b_first, input logic [8:0] b_last);
        return (a_first <= b_last) && (b_first <= a_last);
    endfunction

    assign seq         = u_replay.u_store_window.seq_reg;
    assign sq_head_idx = sq_head[IDX_W-1:0];
    assign head_first  = {1'b0, sq_addr[sq_head_idx]};
    assign head_last   = last_byte(sq_addr[sq_head_idx], sq_size[sq_head_idx]);
    assign head_split  = !sq_fence[sq_head_idx] && (head_last[8:6] != head_first[8:6]);

    // drain passes, two for a store that crosses a line
    assign drn_fire    = drain_take;
    assign drain       = drain_take && (!head_split || drain_second);
    assign drn_writes  = !sq_fence[sq_head_idx];
    assign drn_line    = {{(`NB_LINE_W - 3) {1'b0}}, drain_second ? head_last[8:6] : head_first[8:6]};

    always_comb begin
        for (int b = 0; b < `NB_LINE_BYTES; b++) begin
            logic [8:0] byte_addr;
            byte_addr   = {drn_line[2:0], 6'(b)};
            drn_mask[b] = !sq_fence[sq_head_idx] && (byte_addr >= head_first) && (byte_addr <= head_last);
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            drain_second <= 1'b0;
        end else if (drain) begin
            drain_second <= 1'b0;
        end else if (drain_take) begin
            drain_second <= 1'b1;
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            sq_numbered <= '0;
        end else begin
            for (int q = 0; q < 4; q++) begin
                logic [IDX_W-1:0] tail_offset;
                tail_offset = IDX_W'(q - sq_tail[IDX_W-1:0]);
                if ((store_take || (alloc_fence && (alloc_count != 3'd0))) && (tail_offset == 2'd0)) begin
                    sq_fence[q]    <= !store_take;
                    sq_resolved[q] <= !store_take;
                    sq_addr[q]     <= store_addr;
                    sq_size[q]     <= store_size;
                    sq_numbered[q] <= 1'b0;
                end else if (store_resolve[q] && ({1'b0, IDX_W'(q - sq_head_idx)} < sq_used)) begin
                    sq_resolved[q] <= 1'b1;
                end
            end

            // numbers of the older entries, as each search computes them
            for (int i = 0; i < 4; i++) begin
                if (exec_hit[i]) begin
                    for (int k = 0; k < 4; k++) begin
                        if (PTR_W'(k) < sq_pos[i] - sq_head) begin
                            sq_numbered[IDX_W'(sq_head_idx + k)] <= 1'b1;
                            sq_num[IDX_W'(sq_head_idx + k)]      <= seq + SEQ_W'(k);
                        end
                    end
                end
            end
            if (drain) sq_numbered[sq_head_idx] <= 1'b0;
        end
    end

    // ------------------------------------------------------------------------
    // Search of each load against the older entries
    // ------------------------------------------------------------------------
    // A half forwards from the youngest older resolved store that overlaps
    // it, which must cover the half and lie in one line, or else the load
    // waits. An unresolved store that overlaps a half and is younger than
    // that half's forwarding store is dangerous to the load.
    logic [           3:0] srch_unres;
    logic [           3:0] srch_split;
    logic [           3:0] srch_gran1_en;
    logic [     PTR_W-1:0] srch_bound  [0:3];
    logic [           3:0] srch_danger [0:3];
    logic [           3:0] srch_dgran  [0:3];

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic [      7:0] first;
            logic [      8:0] last;
            logic [      8:0] part0_last;
            logic [      8:0] part1_first;
            logic [      8:0] lo_last;
            logic [PTR_W-1:0] depth;
            logic             have_unres;
            logic [PTR_W-1:0] unres_k;
            logic             have_fwd_lo;
            logic             have_fwd_hi;
            logic [PTR_W-1:0] fwd_lo;
            logic [PTR_W-1:0] fwd_hi;
            logic             cover_lo;
            logic             cover_hi;
            logic [PTR_W-1:0] bound_lo;
            logic [PTR_W-1:0] bound_hi;

            first            = exec_pa_low[i*8+:8];
            last             = last_byte(first, size[i]);
            srch_gran1_en[i] = (last[8:3] != {1'b0, first[7:3]});
            srch_split[i]    = (last[8:6] != {1'b0, first[7:6]});
            part0_last       = srch_gran1_en[i] ? {1'b0, first[7:3], 3'b111} : last;
            part1_first      = {last[8:3], 3'b000};
            lo_last          = srch_split[i] ? part0_last : last;
            depth            = sq_pos[i] - sq_head;

            have_unres  = 1'b0;
            unres_k     = '0;
            have_fwd_lo = 1'b0;
            have_fwd_hi = 1'b0;
            fwd_lo      = '0;
            fwd_hi      = '0;
            cover_lo    = 1'b0;
            cover_hi    = 1'b0;
            for (int k = 0; k < 4; k++) begin
                logic [IDX_W-1:0] q;
                logic [      8:0] s_first;
                logic [      8:0] s_last;
                logic             s_split;
                logic             ov_lo;
                logic             ov_hi;
                q       = IDX_W'(sq_head_idx + k);
                s_first = {1'b0, sq_addr[q]};
                s_last  = last_byte(sq_addr[q], sq_size[q]);
                s_split = (s_last[8:6] != s_first[8:6]);
                ov_lo   = overlaps(s_first, s_last, {1'b0, first}, lo_last);
                ov_hi   = srch_split[i] && overlaps(s_first, s_last, part1_first, last);
                if ((PTR_W'(k) < depth) && !sq_fence[q]) begin
                    if (!sq_resolved[q] && !have_unres) begin
                        have_unres = 1'b1;
                        unres_k    = PTR_W'(k);
                    end
                    if (sq_resolved[q] && ov_lo) begin
                        have_fwd_lo = 1'b1;
                        fwd_lo      = PTR_W'(k);
                        cover_lo    = !s_split && (s_first <= {1'b0, first}) && (s_last >= lo_last);
                    end
                    if (sq_resolved[q] && ov_hi) begin
                        have_fwd_hi = 1'b1;
                        fwd_hi      = PTR_W'(k);
                        cover_hi    = !s_split && (s_first <= part1_first) && (s_last >= last);
                    end
                end
            end

            srch_danger[i] = '0;
            srch_dgran[i]  = '0;
            for (int k = 0; k < 4; k++) begin
                logic [IDX_W-1:0] q;
                logic [      8:0] s_first;
                logic [      8:0] s_last;
                logic             ov_part0;
                logic             ov_lo;
                logic             ov_hi;
                logic             danger_lo;
                logic             danger_hi;
                q         = IDX_W'(sq_head_idx + k);
                s_first   = {1'b0, sq_addr[q]};
                s_last    = last_byte(sq_addr[q], sq_size[q]);
                ov_part0  = overlaps(s_first, s_last, {1'b0, first}, part0_last);
                ov_lo     = overlaps(s_first, s_last, {1'b0, first}, lo_last);
                ov_hi     = srch_split[i] && overlaps(s_first, s_last, part1_first, last);
                danger_lo = ov_lo && (!have_fwd_lo || (PTR_W'(k) > fwd_lo));
                danger_hi = ov_hi && (!have_fwd_hi || (PTR_W'(k) > fwd_hi));
                if ((PTR_W'(k) < depth) && !sq_fence[q] && !sq_resolved[q] && (danger_lo || danger_hi)) begin
                    srch_danger[i][q] = 1'b1;
                    srch_dgran[i][q]  = !(danger_lo && ov_part0);
                end
            end

            // bound: the later of the store after the forwarding store and
            // the oldest unresolved store, the older of the two halves
            bound_lo      = (have_fwd_lo && (fwd_lo + 3'd1 > unres_k)) ? depth - fwd_lo - 3'd1 : depth - unres_k;
            bound_hi      = (have_fwd_hi && (fwd_hi + 3'd1 > unres_k)) ? depth - fwd_hi - 3'd1 : depth - unres_k;
            srch_unres[i] = have_unres;
            srch_bound[i] = !have_unres ? '0 :
                            (srch_split[i] && (bound_hi > bound_lo)) ? bound_hi : bound_lo;
            srch_go[i]    = (!have_fwd_lo || cover_lo) && (!srch_split[i] || !have_fwd_hi || cover_hi);
        end
    end

    // granule sets and tags of each entry, from its address and size
    for (genvar g = 0; g < 4; g++) begin : g_hash
        logic [           8:0] entry_last;
        logic [`NB_GRAN_W-1:0] gran0;
        logic [`NB_GRAN_W-1:0] gran1;

        assign entry_last   = last_byte(pa[g][7:0], size[g]);
        assign gran1_en[g]  = (entry_last[8:3] != {1'b0, pa[g][7:3]});
        assign gran0        = `NB_GRAN_W'(pa[g][7:3]);
        assign gran1        = `NB_GRAN_W'(entry_last[8:3]);
        assign gran0_tag[g] = gran0[GRAN_SET_W+:GRAN_TAG_W];
        assign gran1_tag[g] = gran1[GRAN_SET_W+:GRAN_TAG_W];

        nb_lsu_gran_hash #(
            .IDX_W(GRAN_SET_W)
        ) u_hash0 (
            .gran(gran0),
            .idx (gran0_idx[g])
        );

        nb_lsu_gran_hash #(
            .IDX_W(GRAN_SET_W)
        ) u_hash1 (
            .gran(gran1),
            .idx (gran1_idx[g])
        );
    end

    // A dangerous store that leaves the SQ hands its granule to the load
    always_comb begin
        for (int i = 0; i < 4; i++) begin
            danger_out[i]      = drain && danger_left[i][sq_head_idx];
            danger_out_gran[i] = danger_gran[i][sq_head_idx];
        end
    end

    // ========================================================================
    // L1D replay port: every request is answered two cycles later
    // ========================================================================
    logic             own_req;
    logic [IDX_W-1:0] req_idx;
    logic             req2_void;
    logic [      3:0] younger_than_req;
    logic             req1_valid;
    logic             req1_own;
    logic [IDX_W-1:0] req1_idx;
    logic             req1_gen;
    logic             req1_half;
    logic             req2_valid;
    logic             req2_own;
    logic [IDX_W-1:0] req2_idx;
    logic             req2_gen;
    logic             req2_half;

    assign own_req       = rp_req_valid && !hop_rd_valid;
    assign req_idx       = u_replay.rq_idx_reg;

    // A read of a load makes every earlier read of a younger load stale
    always_comb begin
        for (int i = 0; i < 4; i++) begin
            younger_than_req[i] = own_req && in_queue[i] && in_queue[req_idx] &&
                                  (head_offset[i] > head_offset[req_idx]);
        end
    end
    assign rp_resp_valid = req2_valid;

    always_ff @(posedge clk) begin
        if (rst) begin
            req1_valid <= 1'b0;
            req2_valid <= 1'b0;
        end else begin
            req1_valid <= rp_req_valid;
            req2_valid <= req1_valid;
        end
        req1_own  <= own_req;
        req1_idx  <= req_idx;
        req1_gen  <= gen[req_idx];
        req1_half <= split[req_idx] &&
                     (rp_req_addr[PA_W-1:OFF_W] == pa[req_idx][PA_W-1:OFF_W] + 1'b1);
        req2_void <= younger_than_req[req1_idx];
        req2_own  <= req1_own;
        req2_idx  <= req1_idx;
        req2_gen  <= req1_gen;
        req2_half <= req1_half;
    end

    // ========================================================================
    // Queue and entry updates
    // ========================================================================
    logic [BKT_W-1:0] inv_bucket;
    logic [     11:0] inv_page_off;
    logic [      3:0] removed;
    logic [      3:0] alloc_hit;
    logic [      3:0] commit_hit;
    logic             resp_credit;
    logic [      3:0] taken_older;

    assign inv_page_off = {inv_line[5:0], 6'b000000};
    assign inv_bucket   = `NB_BUCKET_OF(inv_page_off);
    assign resp_credit  = req2_valid && req2_own && !req2_void && !younger_than_req[req2_idx] &&
                          (resp_code == `NB_RESP_HIT) &&
                          (gen[req2_idx] == req2_gen) && in_queue[req2_idx] && done[req2_idx];

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic [IDX_W-1:0] tail_offset;
            tail_offset   = IDX_W'(i - tail[IDX_W-1:0]);
            removed[i]    = flush_valid && in_queue[i] && ({1'b0, head_offset[i]} >= flush_at);
            commit_hit[i] = in_queue[i] && ({1'b0, head_offset[i]} < commit_count);
            alloc_hit[i]  = ({1'b0, tail_offset} < alloc_count);
            exec_hit[i]   = exec[i] && in_queue[i] && !done[i];
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            head     <= '0;
            tail     <= '0;
            sq_head  <= '0;
            sq_tail  <= '0;
            base_tag <= '0;
            gen      <= '0;
            done     <= '0;
            fence    <= '0;
        end else begin
            head     <= head + commit_count;
            base_tag <= base_tag + TAG_W'(commit_count);
            tail     <= flush_valid ? head + flush_at : tail + alloc_count;
            sq_head  <= sq_head + PTR_W'(drain);
            if (flush_valid && (flush_at < used)) begin
                sq_tail <= sq_pos[(head[IDX_W-1:0] + flush_at[IDX_W-1:0]) % 4];
            end else begin
                sq_tail <= sq_tail + PTR_W'(store_take) + PTR_W'(alloc_fence && (alloc_count != 3'd0));
            end

            for (int i = 0; i < 4; i++) begin
                if (alloc_hit[i]) begin
                    gen[i]    <= ~gen[i];
                    done[i]   <= 1'b0;
                    fence[i]  <= alloc_fence;
                    sq_pos[i] <= sq_tail + PTR_W'(store_take);
                    size[i]   <= alloc_size[i*2+:2];
                    sign[i]   <= alloc_signed[i];
                end else if (exec_hit[i]) begin
                    done[i] <= 1'b1;
                end
            end
        end

        for (int i = 0; i < 4; i++) begin
            logic [BKT_W-1:0] b0;
            logic [BKT_W-1:0] b1;
            b0 = exec_bucket0[i*BKT_W+:BKT_W];
            b1 = exec_bucket1[i*BKT_W+:BKT_W];
            if (exec_hit[i]) begin
                nocheck[i]    <= exec_nocheck[i];
                reord[i]      <= exec_reord[i];
                unres[i]      <= ADDR_CHECK ? srch_unres[i] : exec_unres[i];
                split[i]      <= srch_split[i];
                bound[i]      <= srch_bound[i];
                danger[i]     <= |srch_danger[i];
                danger_left[i] <= srch_danger[i];
                danger_gran[i] <= srch_dgran[i];
                danger_out_seen[i] <= 1'b0;
                bucket0[i]    <= b0;
                bucket1[i]    <= b1;
                pa[i]         <= PA_W'(exec_pa_low[i*8+:8]);
                snoop0[i]     <= snoop_epochs[b0*EPOCH_W+:EPOCH_W];
                snoop1[i]     <= snoop_epochs[b1*EPOCH_W+:EPOCH_W];
                fill_stamp[i] <= fill_epoch;
                rpl_stamp[i]  <= rpl_epoch;
                wrapped[i]    <= wrap_now;
                snoop_seen[i] <= inv_valid && ((inv_bucket == b0) ||
                                               (srch_split[i] && (inv_bucket == b1)));
                fill_seen[i]  <= fill_valid;
                rpl_seen[i]   <= taken_older[i];
                got_lo[i]     <= 1'b0;
                got_hi[i]     <= 1'b0;
            end else begin
                wrapped[i]    <= wrapped[i] || (done[i] && wrap_now);
                if (danger_out[i]) begin
                    danger_left[i][sq_head_idx] <= 1'b0;
                    danger_out_seen[i]          <= 1'b1;
                    danger_out_gran_hi[i]       <= danger_out_gran[i];
                end
                snoop_seen[i] <= snoop_seen[i] ||
                                 (inv_valid && ((inv_bucket == bucket0[i]) ||
                                                (split[i] && (inv_bucket == bucket1[i]))));
                fill_seen[i]  <= fill_seen[i] || fill_valid;
                rpl_seen[i]   <= rpl_seen[i] || taken_older[i];
                if (younger_than_req[i]) begin
                    got_lo[i] <= 1'b0;
                    got_hi[i] <= 1'b0;
                end else if (resp_credit && (req2_idx == i)) begin
                    got_lo[i] <= got_lo[i] || !req2_half;
                    got_hi[i] <= got_hi[i] || req2_half;
                end
            end
        end
    end

    // ========================================================================
    // Property: no reordered load passes unreplayed
    // ========================================================================
    logic [2:0] pass_count;
    logic [3:0] passing;
    logic [3:0] need;
    logic [3:0] need_rule;
    logic [3:0] replayed;

    assign pass_count = u_replay.pass_count;

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic [IDX_W-1:0] chk_offset;
            logic             changed;
            chk_offset  = IDX_W'(i - chk_idx);
            passing[i]  = ({1'b0, chk_offset} < pass_count) && ({1'b0, chk_offset} < chk_room) &&
                          !removed[i];
            changed     = (filter == `NB_FILTER_NUS_NRS) ? snoop_seen[i] :
                          (filter == `NB_FILTER_NUS_NRM) ? fill_seen[i] : 1'b1;
            need_rule[i] = !nocheck[i] && (reord[i] || rpl_seen[i]) && (unres[i] || changed);
            need[i]      = ADDR_CHECK ? (!nocheck[i] && (danger[i] || ((reord[i] || rpl_seen[i]) && changed))) :
                                        need_rule[i];
            replayed[i] = got_lo[i] && (!split[i] || got_hi[i]);
        end
    end

    // An older load passing on its replay took a read performed after this
    // load executed. A read that is dropped or sent again marks nothing.
    always_comb begin
        for (int i = 0; i < 4; i++) begin
            taken_older[i] = 1'b0;
            for (int j = 0; j < 4; j++) begin
                if (passing[j] && need[j] && replayed[j] && in_queue[j] &&
                    (head_offset[j] < head_offset[i]))
                    taken_older[i] = 1'b1;
            end
        end
    end

    // A replay read names an executed, unchecked load with no older store
    // left in the store queue, at the address of one of its lines.
    logic req_ok;

    logic older_done;

    always_comb begin
        older_done = 1'b1;
        for (int j = 0; j < 4; j++) begin
            if (in_queue[j] && (head_offset[j] < head_offset[req_idx]) && !done[j]) older_done = 1'b0;
        end
    end

    assign req_ok = in_queue[req_idx] && done[req_idx] && !nocheck[req_idx] && older_done &&
                    (head_offset[req_idx] >= checked[IDX_W-1:0]) && (checked != 3'd4) &&
                    (sq_head == sq_pos[req_idx]) &&
                    ((rp_req_addr == pa[req_idx]) ||
                     (split[req_idx] && (rp_req_addr == {pa[req_idx][PA_W-1:OFF_W] + 1'b1, 6'b000000})));

    always_comb begin
        if (!rst) begin
            for (int i = 0; i < 4; i++) begin
                assert (!(passing[i] && need[i]) || replayed[i]);
            end
            assert (!own_req || req_ok);

            // nothing read or passed while a squash waits for its flush
            assert (!squash_pending || (!own_req && (pass_count == 3'd0)));
        end
    end

    // ========================================================================
    // Invariants that close the induction
    // ========================================================================
    // Load record fields as the replay stages carry them
    localparam F_BUCKET1 = 2 * `NB_SSIT_IDX_W;
    localparam F_BUCKET0 = F_BUCKET1 + BKT_W;
    localparam F_UNRES   = F_BUCKET0 + BKT_W;
    localparam F_REORD   = F_UNRES + 1;
    localparam F_NOCHECK = F_REORD + 1;
    localparam F_SPLIT   = F_NOCHECK + 1;
    localparam F_TAG     = F_SPLIT + 5 + `NB_SIZE_W;
    localparam INFO_W    = F_TAG + TAG_W + 1;

    localparam C_SNOOP = 0;
    localparam C_FILL  = 1;
    localparam C_OLDER = 2;

    logic [IDX_W-1:0] head_idx;
    logic [PTR_W-1:0] chk_off;
    logic [PTR_W-1:0] rd_off;
    logic [PTR_W-1:0] chk_reg_off;
    logic [PTR_W-1:0] rd_reg_off;

    assign head_idx    = head[IDX_W-1:0];
    assign chk_off     = chk_ptr - head;
    assign rd_off      = rpl_ptr - head;
    assign chk_reg_off = u_replay.chk_reg - head;
    assign rd_reg_off  = u_replay.rd_reg - head;

    // Stages from the compare stage (0) back to the request stage (3)
    logic [            3:0] st_valid;
    logic [            3:0] st_last;
    logic [            3:0] st_read;
    logic [     INFO_W-1:0] st_info [0:3];
    logic [            2:0] st_chg  [0:3];
    logic [      TAG_W-1:0] st_pos  [0:3];
    logic [      IDX_W-1:0] st_idx  [0:3];
    logic                   busy;

    always_comb begin
        st_valid   = {u_replay.rq_valid_reg, u_replay.s1_valid_reg, u_replay.s2_valid_reg,
                      u_replay.s3_valid_reg};
        st_last    = {u_replay.rq_last_reg, u_replay.s1_last_reg, u_replay.s2_last_reg, 1'b1};
        st_read    = {u_replay.rq_read_reg, u_replay.s1_read_reg, u_replay.s2_read_reg,
                      u_replay.s3_read_reg};
        st_info[0] = u_replay.s3_info_reg;
        st_info[1] = u_replay.s2_info_reg;
        st_info[2] = u_replay.s1_info_reg;
        st_info[3] = u_replay.rq_info_reg;
        st_chg[0]  = u_replay.s3_chg_reg;
        st_chg[1]  = u_replay.s2_chg_reg;
        st_chg[2]  = u_replay.s1_chg_reg;
        st_chg[3]  = u_replay.rq_chg_reg;
        for (int x = 0; x < 4; x++) begin
            st_pos[x] = st_info[x][F_TAG+:TAG_W] - base_tag;
            st_idx[x] = IDX_W'(head_idx + st_pos[x][IDX_W-1:0]);
        end
        busy = |st_valid;
    end

    // Owner of the first-line result kept for a split compare
    logic [TAG_W-1:0] lo_tag;

    always_ff @(posedge clk) begin
        if (u_replay.s2_valid_reg && !u_replay.s2_last_reg) lo_tag <= u_replay.s2_info_reg[F_TAG+:TAG_W];
    end

    // ------------------------------------------------------------------------
    // Queue and entries
    // ------------------------------------------------------------------------
    logic queue_ok;
    logic entries_ok;
    logic stamps_ok;
    logic seen_ok;

    always_comb begin
        queue_ok   = (used <= 3'd4) && (sq_used <= 3'd4) &&
                     (chk_reg_off <= 3'd4) && (rd_reg_off <= 3'd4) && (chk_reg_off <= rd_reg_off) &&
                     (chk_off <= rd_off) && (rd_off <= used);
        entries_ok = 1'b1;
        stamps_ok  = 1'b1;
        seen_ok    = 1'b1;
        for (int i = 0; i < 4; i++) begin
            logic [IDX_W-1:0] next;
            logic [PTR_W-1:0] pos_depth;
            logic [PTR_W-1:0] next_depth;
            logic             snoop_moved;
            logic             doomed;
            next       = IDX_W'(i + 1);
            pos_depth  = sq_pos[i] - sq_head;
            next_depth = sq_pos[next] - sq_head;
            if (in_queue[i]) begin
                // store positions lie in the SQ and rise in program order
                if (pos_depth > sq_used) queue_ok = 1'b0;
                if (fence[i] && (pos_depth == sq_used)) queue_ok = 1'b0;
                if (({1'b0, head_offset[i]} + 3'd1 < used) &&
                    (next_depth < pos_depth + PTR_W'(fence[i]))) queue_ok = 1'b0;

                // every entry behind the read pointer has executed
                if (({1'b0, head_offset[i]} < rd_off) && !done[i]) entries_ok = 1'b0;
                if (fence[i] && done[i] && !nocheck[i]) entries_ok = 1'b0;
            end

            // stamps run behind their counters unless a wrap was recorded
            if (in_queue[i] && done[i] && !wrapped[i]) begin
                if (snoop0[i] > snoop_epochs[bucket0[i]*EPOCH_W+:EPOCH_W]) stamps_ok = 1'b0;
                if (snoop1[i] > snoop_epochs[bucket1[i]*EPOCH_W+:EPOCH_W]) stamps_ok = 1'b0;
                if (fill_stamp[i] > fill_epoch) stamps_ok = 1'b0;
                if (rpl_stamp[i] > rpl_epoch) stamps_ok = 1'b0;
            end

            // an event seen since execution has moved the load's stamp,
            // except a squash pass for the loads that its flush will remove
            snoop_moved = (snoop0[i] != snoop_epochs[bucket0[i]*EPOCH_W+:EPOCH_W]) ||
                          (split[i] && (snoop1[i] != snoop_epochs[bucket1[i]*EPOCH_W+:EPOCH_W]));
            doomed      = u_replay.wait_flush_reg && ({1'b0, head_offset[i]} >= chk_off);
            if (in_queue[i] && done[i] && !wrapped[i]) begin
                if (snoop_seen[i] && !snoop_moved) seen_ok = 1'b0;
                if (fill_seen[i] && (fill_stamp[i] == fill_epoch)) seen_ok = 1'b0;
                if (rpl_seen[i] && !doomed && (rpl_stamp[i] == rpl_epoch)) seen_ok = 1'b0;
            end
        end
    end

    // ------------------------------------------------------------------------
    // Loads in flight
    // ------------------------------------------------------------------------
    // The loads from chk_ptr up to rpl_ptr are in flight in age order, one
    // per stage. A first line carries the position of the next load to
    // finish, which is the load at rpl_ptr while it waits in the request
    // stage. A flush may leave a first line there with lo_sent clear, and
    // that line is then sent again.
    logic             flight_ok;
    logic             fields_ok;
    logic             port_ok;
    logic             lines_ok;
    logic [PTR_W-1:0] expect_pos;

    always_comb begin
        flight_ok  = 1'b1;
        fields_ok  = 1'b1;
        port_ok    = 1'b1;
        lines_ok   = 1'b1;
        expect_pos = chk_off;
        for (int x = 0; x < 4; x++) begin
            logic [IDX_W-1:0] e;
            logic             first_ahead;
            e = st_idx[x];
            if (st_valid[x]) begin
                if (st_pos[x] != TAG_W'(expect_pos)) flight_ok = 1'b0;
                if (st_last[x]) expect_pos = expect_pos + 3'd1;
                if (!st_last[x] && !(st_read[x] && split[e])) flight_ok = 1'b0;
                if (!(st_pos[x] < TAG_W'(used)) || !done[e]) flight_ok = 1'b0;

                // fields as the entry holds them, and events seen since
                if (st_info[x][F_NOCHECK] != nocheck[e]) fields_ok = 1'b0;
                if (st_info[x][F_REORD] != reord[e]) fields_ok = 1'b0;
                if (ADDR_CHECK ? (danger[e] && !nocheck[e] && !st_info[x][F_UNRES]) :
                                 (st_info[x][F_UNRES] != unres[e])) fields_ok = 1'b0;
                if (st_info[x][F_SPLIT] != split[e]) fields_ok = 1'b0;
                if (st_info[x][F_BUCKET0+:BKT_W] != bucket0[e]) fields_ok = 1'b0;
                if (st_info[x][F_BUCKET1+:BKT_W] != bucket1[e]) fields_ok = 1'b0;
                if (snoop_seen[e] && !st_chg[x][C_SNOOP]) fields_ok = 1'b0;
                if (fill_seen[e] && !st_chg[x][C_FILL]) fields_ok = 1'b0;
                if (rpl_seen[e] && !st_chg[x][C_OLDER] && !reord[e]) fields_ok = 1'b0;

                // a read names a checked load whose older stores have left
                if (st_read[x] && (nocheck[e] || (sq_head != sq_pos[e]))) port_ok = 1'b0;
            end

            // the second line of a split read follows its first line, or
            // the first-line result belongs to it and its hit was credited
            if (st_valid[x] && st_last[x] && st_read[x] && split[e]) begin
                first_ahead = 1'b0;
                for (int y = 1; y < x; y++) begin
                    if (st_valid[y] && !st_last[y] && (st_pos[y] == st_pos[x])) first_ahead = 1'b1;
                end
                if (!first_ahead && ((lo_tag != st_info[x][F_TAG+:TAG_W]) ||
                                     (u_replay.lo_hit_reg && !got_lo[e]))) lines_ok = 1'b0;
            end
        end
        if (expect_pos != rd_off) flight_ok = 1'b0;
        if (!ADDR_CHECK && u_replay.lo_sent_reg && !(u_replay.rq_valid_reg && !u_replay.rq_last_reg))
            lines_ok = 1'b0;

        // request stage: index and address of its line
        if (u_replay.rq_valid_reg) begin
            if (u_replay.rq_idx_reg != st_idx[3]) port_ok = 1'b0;
            if (u_replay.rq_read_reg &&
                (u_replay.rq_addr_reg != ((u_replay.rq_last_reg && split[st_idx[3]]) ?
                                          {pa[st_idx[3]][PA_W-1:OFF_W] + 1'b1, 6'b000000} :
                                          pa[st_idx[3]]))) port_ok = 1'b0;
        end

        // reads in flight on the port, and their answers
        if (u_replay.s1_valid_reg && u_replay.s1_read_reg &&
            !(req1_valid && req1_own && (req1_idx == st_idx[2]) && (req1_gen == gen[st_idx[2]]) &&
              (req1_half == (u_replay.s1_last_reg && split[st_idx[2]])))) port_ok = 1'b0;
        if (u_replay.s2_valid_reg && u_replay.s2_read_reg &&
            !(req2_valid && req2_own && !req2_void && (req2_idx == st_idx[1]) &&
              (req2_gen == gen[st_idx[1]]) &&
              (req2_half == (u_replay.s2_last_reg && split[st_idx[1]])))) port_ok = 1'b0;
        if (u_replay.s3_valid_reg && u_replay.s3_read_reg && u_replay.s3_hit_reg &&
            !(split[st_idx[0]] ? got_hi[st_idx[0]] : got_lo[st_idx[0]])) port_ok = 1'b0;
    end

    // ------------------------------------------------------------------------
    // Fill wait, mismatch and squash
    // ------------------------------------------------------------------------
    logic [IDX_W-1:0] chk_idx_now;
    logic             parked;

    assign chk_idx_now = IDX_W'(head_idx + chk_off[IDX_W-1:0]);
    assign parked      = !busy && (rd_off == chk_off);

    always_comb begin
        if (!rst) begin
            assert (queue_ok);
            assert (entries_ok);
            assert (stamps_ok);
            assert (seen_ok);
            assert (flight_ok);
            assert (fields_ok);
            assert (port_ok);
            assert (lines_ok);

            // a load waiting for its fill sits at chk_ptr with nothing in flight
            assert ((u_replay.hold_reg == 2'b00) ||
                    (parked && !u_replay.late_valid_reg && !u_replay.wait_flush_reg && (chk_off < used) &&
                     done[chk_idx_now] &&
                     (u_replay.hold_tag_reg == base_tag + TAG_W'(chk_off))));

            // a mismatched load sits at chk_ptr with both its lines answered
            assert (!u_replay.late_valid_reg ||
                    (parked && !u_replay.wait_flush_reg && (chk_off < used) && done[chk_idx_now] &&
                     (u_replay.late_tag_reg == base_tag + TAG_W'(chk_off)) &&
                     (u_replay.younger_tag_reg == u_replay.late_tag_reg + 8'd1) &&
                     got_lo[chk_idx_now] && (!split[chk_idx_now] || got_hi[chk_idx_now])));

            // after the squash only its flush or an empty queue moves on
            assert (u_replay.wait_flush_reg == squash_pending);
            assert (!u_replay.wait_flush_reg ||
                    (parked && (squash_pending_tag + 8'd1 == base_tag + TAG_W'(chk_off)) &&
                     (u_replay.younger_tag_reg == squash_pending_tag + 8'd1)));
        end
    end

    // ========================================================================
    // Store numbering and the address check
    // ========================================================================
    // Every entry leaves the SQ with the number its searches computed
    always_comb begin
        if (!rst && ADDR_CHECK) begin
            assert (!(drain && sq_numbered[sq_head_idx]) || (seq == sq_num[sq_head_idx]));
        end
    end

    localparam GRAN_SETS = 1 << GRAN_SET_W;
    localparam GRAN_WAYS = 2 * GRAN_SETS;

    logic [           3:0] cap_valid;
    logic [     PTR_W-1:0] cap_ptr;
    logic [           3:0] look_valid;
    logic [           3:0] look_hit;
    logic [     PTR_W-1:0] look_ptr;
    logic                  numbers_ok;
    logic                  danger_ok;
    logic                  table_ok;
    logic                  sets_ok;
    logic                  capture_ok;
    logic                  look_ok;
    logic [`NB_GRAN_W-1:0] head_gran;
    logic [GRAN_SET_W-1:0] head_gran_set;
    logic [GRAN_TAG_W-1:0] head_gran_tag;
    logic [           7:0] head_first_bytes;

    // granule table
    logic [ GRAN_WAYS-1:0] way_valid;
    logic [GRAN_TAG_W-1:0] way_tag     [0:GRAN_WAYS-1];
    logic [     SEQ_W-1:0] way_num     [0:GRAN_WAYS-1];
    logic [           7:0] way_bytes   [0:GRAN_WAYS-1];
    logic [ GRAN_SETS-1:0] set_last;
    logic [ GRAN_SETS-1:0] evict_valid;
    logic [     SEQ_W-1:0] evict_num   [0:GRAN_SETS-1];

    assign way_valid   = u_replay.u_store_window.way_valid_reg;
    assign set_last    = u_replay.u_store_window.set_last_reg;
    assign evict_valid = u_replay.u_store_window.evict_valid_reg;

    always_comb begin
        for (int w = 0; w < GRAN_WAYS; w++) begin
            way_tag[w]   = u_replay.u_store_window.way_tag_reg[w];
            way_num[w]   = u_replay.u_store_window.way_num_reg[w];
            way_bytes[w] = u_replay.u_store_window.way_bytes_reg[w];
        end
        for (int e = 0; e < GRAN_SETS; e++) begin
            evict_num[e] = u_replay.u_store_window.evict_num_reg[e];
        end
    end

    // first granule of a split store, written by its first pass with the
    // bytes up to the end of its line
    assign head_gran        = `NB_GRAN_W'(head_first[8:3]);
    assign head_gran_tag    = head_gran[GRAN_SET_W+:GRAN_TAG_W];
    assign head_first_bytes = 8'hff << head_first[2:0];

    nb_lsu_gran_hash #(
        .IDX_W(GRAN_SET_W)
    ) u_hash_head (
        .gran(head_gran),
        .idx (head_gran_set)
    );

    // Number n, written since the last wrap, lies inside the bound of a load
    // depth entries behind the SQ head: 1 <= count + depth - n <= bound. The
    // distance is taken without wrapping so that a number a whole counter
    // period back never reads as inside.
    function automatic logic in_bound(input logic [SEQ_W-1:0] n, input logic [SEQ_W-1:0] count,
                                      input logic [PTR_W-1:0] depth, input logic [PTR_W-1:0] bound);
        logic [SEQ_W:0] distance;
        distance = {1'b0, count - n} + (SEQ_W + 1)'(depth);
        return (n <= count) && (distance != '0) && (distance <= (SEQ_W + 1)'(bound));
    endfunction

    assign cap_valid  = u_replay.u_store_window.cap_valid_reg;
    assign cap_ptr    = u_replay.u_store_window.cap_ptr_reg;
    assign look_valid = u_replay.u_store_window.look_valid_reg;
    assign look_hit   = u_replay.u_store_window.look_hit_reg;
    assign look_ptr   = u_replay.u_store_window.look_ptr_reg;

    always_comb begin
        numbers_ok = 1'b1;
        danger_ok  = 1'b1;
        table_ok   = 1'b1;
        sets_ok    = 1'b1;
        capture_ok = 1'b1;
        look_ok    = 1'b1;

        // numbers follow the positions in the SQ
        for (int q = 0; q < 4; q++) begin
            logic [PTR_W-1:0] offset;
            offset = PTR_W'(IDX_W'(q - sq_head_idx));
            if (sq_numbered[q] && (offset < sq_used) && (sq_num[q] != seq + SEQ_W'(offset))) numbers_ok = 1'b0;
        end
        if (drain_second && !(head_split && (sq_used != 3'd0) && sq_resolved[sq_head_idx] &&
                              ((used == 3'd0) || (sq_pos[head[IDX_W-1:0]] != sq_head)))) numbers_ok = 1'b0;

        if (u_replay.u_store_window.seq_last_reg != seq - SEQ_W'(1)) numbers_ok = 1'b0;
        for (int q = 0; q < 4; q++) begin
            if (sq_fence[q] && !sq_resolved[q] && (PTR_W'(IDX_W'(q - sq_head_idx)) < sq_used)) numbers_ok = 1'b0;
        end

        // Every number was written since the last wrap, so none is ahead of
        // the counter, and only the way written by the first pass of a split
        // store holds the counter itself. Ways fill from way 0, and an
        // evicted number exists only in a full set.
        for (int e = 0; e < GRAN_SETS; e++) begin
            for (int w = 0; w < 2; w++) begin
                if (way_valid[2*e+w] && !((way_num[2*e+w] < seq) ||
                                          (drain_second && (way_num[2*e+w] == seq) &&
                                           (GRAN_SET_W'(e) == head_gran_set) &&
                                           (way_tag[2*e+w] == head_gran_tag)))) sets_ok = 1'b0;
                if (evict_valid[e] && way_valid[2*e+w] && (evict_num[e] > way_num[2*e+w])) sets_ok = 1'b0;
            end
            if (evict_valid[e] && !(evict_num[e] < seq)) sets_ok = 1'b0;
            if (way_valid[2*e+1] && !way_valid[2*e]) sets_ok = 1'b0;
            if (evict_valid[e] && !way_valid[2*e+1]) sets_ok = 1'b0;

            // the way written last is the younger, and a tag sits in one way
            if (way_valid[2*e] && way_valid[2*e+1]) begin
                if (way_num[2*e+set_last[e]] < way_num[2*e+!set_last[e]]) sets_ok = 1'b0;
                if (way_tag[2*e] == way_tag[2*e+1]) sets_ok = 1'b0;
            end
        end

        // the first pass of a split store has written its granule
        if (drain_second) begin
            logic held;
            held = 1'b0;
            for (int w = 0; w < 2; w++) begin
                if (way_valid[2*head_gran_set+w] && (way_tag[2*head_gran_set+w] == head_gran_tag) &&
                    (way_num[2*head_gran_set+w] == seq) &&
                    ((way_bytes[2*head_gran_set+w] & head_first_bytes) == head_first_bytes)) held = 1'b1;
            end
            if (!held) table_ok = 1'b0;
        end

        for (int i = 0; i < 4; i++) begin
            logic [     PTR_W-1:0] depth;
            logic [GRAN_SET_W-1:0] set;
            logic [GRAN_TAG_W-1:0] tag;
            logic [           7:0] bytes;
            logic                  held;
            depth  = sq_pos[i] - sq_head;
            set    = danger_out_gran_hi[i] ? gran1_idx[i] : gran0_idx[i];
            tag    = danger_out_gran_hi[i] ? gran1_tag[i] : gran0_tag[i];
            bytes  = danger_out_gran_hi[i] ? 8'(load_bytes(pa[i][7:0], size[i]) >> 8) :
                                             8'(load_bytes(pa[i][7:0], size[i]));
            if (in_queue[i] && done[i]) begin
                // dangerous stores still in the SQ lie between its head and the load
                for (int q = 0; q < 4; q++) begin
                    logic [PTR_W-1:0] offset;
                    logic [      8:0] first;
                    logic [      8:0] last;
                    logic [      8:0] gran_first;
                    offset     = PTR_W'(IDX_W'(q - sq_head_idx));
                    first      = {1'b0, pa[i][7:0]};
                    last       = last_byte(pa[i][7:0], size[i]);
                    gran_first = danger_gran[i][q] ? {last[8:3], 3'b000} : {first[8:3], 3'b000};
                    if (danger_left[i][q] &&
                        ((offset >= depth) || (depth - offset > bound[i]) || sq_fence[q] ||
                         !overlaps({1'b0, sq_addr[q]}, last_byte(sq_addr[q], sq_size[q]),
                                   (gran_first > first) ? gran_first : first,
                                   (gran_first + 9'd7 < last) ? gran_first + 9'd7 : last) ||
                         (danger_gran[i][q] && !gran1_en[i]))) danger_ok = 1'b0;
                end
                if (danger[i] && !unres[i]) danger_ok = 1'b0;
                if (split[i] != (last_byte(pa[i][7:0], size[i]) >> 6 != {2'b00, pa[i][7:6]})) danger_ok = 1'b0;
                if (pa[i][PA_W-1:8] != '0) danger_ok = 1'b0;
                if (danger[i] && !danger_out_seen[i] && (danger_left[i] == 4'b0000)) danger_ok = 1'b0;
                if ((danger_out_seen[i] || (danger_left[i] != 4'b0000)) && !danger[i]) danger_ok = 1'b0;
                if (danger_out_seen[i] && danger_out_gran_hi[i] && !gran1_en[i]) danger_ok = 1'b0;

                // The granule of a dangerous store that left sits in a way of
                // its set with a number inside the load's bound and a byte
                // that the load reads, or was evicted since and the set's
                // evicted number is inside the bound, until a wrap marks the
                // load.
                if (danger_out_seen[i] && (depth >= bound[i])) danger_ok = 1'b0;
                held = 1'b0;
                for (int w = 0; w < 2; w++) begin
                    if (way_valid[2*set+w] && (way_tag[2*set+w] == tag) && (|(way_bytes[2*set+w] & bytes)) &&
                        in_bound(way_num[2*set+w], seq, depth, bound[i])) held = 1'b1;
                end
                if (evict_valid[set] && in_bound(evict_num[set], seq, depth, bound[i])) held = 1'b1;
                if (danger_out_seen[i] && !wrapped[i] && !held) table_ok = 1'b0;
            end
        end

        // captured and looked-up window entries are still those loads
        for (int x = 0; x < 4; x++) begin
            logic [IDX_W-1:0] e;
            e = IDX_W'(cap_ptr + x);
            if (cap_valid[x] && in_queue[e] && done[e] &&
                ((u_replay.u_store_window.cap_sq_pos_reg[x*PTR_W+:PTR_W] != sq_pos[e]) ||
                 (u_replay.u_store_window.cap_bound_reg[x*PTR_W+:PTR_W] != bound[e]) ||
                 (u_replay.u_store_window.cap_gran0_reg[x*GRAN_SET_W+:GRAN_SET_W] != gran0_idx[e]) ||
                 (u_replay.u_store_window.cap_gran1_reg[x*GRAN_SET_W+:GRAN_SET_W] != gran1_idx[e]) ||
                 (u_replay.u_store_window.cap_tag0_reg[x*GRAN_TAG_W+:GRAN_TAG_W] != gran0_tag[e]) ||
                 (u_replay.u_store_window.cap_tag1_reg[x*GRAN_TAG_W+:GRAN_TAG_W] != gran1_tag[e]) ||
                 (u_replay.u_store_window.cap_gran1_en_reg[x] != gran1_en[e]) ||
                 ((x == 0) && (u_replay.u_store_window.cap_bytes_reg != load_bytes(pa[e][7:0], size[e])))))
                capture_ok = 1'b0;
            e = IDX_W'(look_ptr + x);
            if (look_valid[x] && in_queue[e] && done[e]) begin
                if (sq_head != sq_pos[e]) look_ok = 1'b0;
                if (danger_out_seen[e] && !wrapped[e] && !look_hit[x]) look_ok = 1'b0;
            end
        end

        // A first line sent alone waits in the request stage with its load
        // captured, or has just left it with the load looked up, so a write
        // of the check bit cannot hold back its second line.
        if (u_replay.lo_sent_reg &&
            !((u_replay.rq_valid_reg && !u_replay.rq_last_reg && cap_valid[0] && (cap_ptr == rpl_ptr)) ||
              (!u_replay.rq_valid_reg && u_replay.s1_valid_reg && !u_replay.s1_last_reg && look_valid[0] &&
               (look_ptr == rpl_ptr)))) look_ok = 1'b0;

        if (!rst && ADDR_CHECK) begin
            assert (numbers_ok);
            assert (danger_ok);
            assert (table_ok);
            assert (sets_ok);
            assert (capture_ok);
            assert (look_ok);
        end
    end

endmodule
