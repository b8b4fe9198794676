// ============================================================================
// tb_load_queue_env.sv : load queue stimulus, reference model and checks
// ============================================================================
`include "nb_lsu_defs.vh"

module tb_load_queue_env #(
    parameter int LQ_DEPTH   = 96,
    parameter int SQ_DEPTH   = 64,
    parameter int EPOCH_W    = 8,
    parameter int CYCLES     = 20000,
    parameter int SEED       = 1,
    parameter int GRAN_SET_W = `NB_GRAN_SET_W
) (
    input  logic clk,
    input  logic rst,
    output logic finished,
    output int   errors
);

    localparam int LQ_IDX_W = $clog2(LQ_DEPTH);
    localparam int SQ_IDX_W = $clog2(SQ_DEPTH);
    localparam int LQ_PTR_W = LQ_IDX_W + 1;
    localparam int SQ_PTR_W = SQ_IDX_W + 1;
    localparam int MSHR_IDS = (SQ_PTR_W < 4) ? (1 << SQ_PTR_W) : 8;
    localparam int GIDX_W = GRAN_SET_W;
    localparam int GTAG_W = `NB_GRAN_W - GRAN_SET_W;
    localparam int BUCKET_W = `NB_BUCKET_W;

    localparam int EXE_PEND = 0;
    localparam int EXE_PARK = 1;
    localparam int EXE_WOKEN = 2;
    localparam int EXE_DONE = 3;

    // ========================================================================
    // DUT inputs and outputs
    // ========================================================================
    logic mid_rst;
    logic dut_rst;

    assign dut_rst = rst || mid_rst;

    logic [                 3:0] alloc_valid;
    logic [      4*LQ_IDX_W-1:0] alloc_idx;
    logic [      4*SQ_PTR_W-1:0] alloc_sq_pos;
    logic [     4*`NB_TAG_W-1:0] alloc_tag;
    logic [      4*`NB_OP_W-1:0] alloc_op;
    logic [    4*`NB_FUNC_W-1:0] alloc_func;
    logic [    4*`NB_SIZE_W-1:0] alloc_size;
    logic [                 3:0] alloc_signed;
    logic [                 3:0] alloc_aq;
    logic [                 3:0] alloc_rl;
    logic [4*`NB_SSIT_IDX_W-1:0] alloc_ssit;
    logic [                 3:0] pred_valid;
    logic [      4*LQ_IDX_W-1:0] pred_lq_idx;
    logic [      4*SQ_PTR_W-1:0] pred_sq_ptr;
    logic [        LQ_PTR_W-1:0] head_ptr;
    logic [        LQ_PTR_W-1:0] tail_ptr;
    logic [                 2:0] commit_n;
    logic [        SQ_PTR_W-1:0] sq_head_ptr;
    logic [       `NB_TAG_W-1:0] head_tag;
    logic                        flush_valid;
    logic [       `NB_TAG_W-1:0] flush_tag;
    logic [          LQ_IDX_W:0] flush_keep;
    logic [     4*`NB_TAG_W-1:0] head_tags;
    logic [                 3:0] head_valid;
    logic [        LQ_PTR_W-1:0] chk_ptr;
    logic [                 2:0] ready_n;
    logic [      2*LQ_IDX_W-1:0] l0_idx;
    logic [    2*`NB_SIZE_W-1:0] l0_size;
    logic [                 1:0] l0_signed;
    logic [      2*`NB_OP_W-1:0] l0_op;
    logic [      2*SQ_PTR_W-1:0] l0_sq_pos;
    logic [                 1:0] l0_pred_valid;
    logic [      2*SQ_PTR_W-1:0] l0_pred_sq;
    logic [                 1:0] rei_valid;
    logic [      2*LQ_IDX_W-1:0] rei_idx;
    logic [     2*`NB_TAG_W-1:0] rei_tag;
    logic [      2*`NB_VA_W-1:0] rei_va;
    logic [    2*`NB_SIZE_W-1:0] rei_size;
    logic [                 1:0] rei_signed;
    logic [      2*`NB_OP_W-1:0] rei_op;
    logic [      2*SQ_PTR_W-1:0] rei_sq_pos;
    logic [                 1:0] rei_accept;
    logic [                 1:0] wr_valid;
    logic [      2*LQ_IDX_W-1:0] wr_idx;
    logic [                 1:0] wr_done;
    logic [                 1:0] wr_fault;
    logic [    2*`NB_WAKE_W-1:0] wr_wake;
    logic [      2*SQ_PTR_W-1:0] wr_wake_id;
    logic [                 1:0] wr_wake_data;
    logic [                 1:0] wr_wake_now;
    logic [      2*`NB_VA_W-1:0] wr_va;
    logic [      2*`NB_PA_W-1:0] wr_pa;
    logic [    2*`NB_LINE_W-1:0] wr_pa_hi;
    logic [                 1:0] wr_split;
    logic [                 1:0] wr_io;
    logic [      2*`NB_XLEN-1:0] wr_value;
    logic [                 1:0] wr_unres;
    logic [2*`NB_SSIT_IDX_W-1:0] wr_unres_ssit;
    logic [       2*EPOCH_W-1:0] wr_snoop0;
    logic [       2*EPOCH_W-1:0] wr_snoop1;
    logic [  2*`NB_BUCKET_W-1:0] wr_bucket0;
    logic [  2*`NB_BUCKET_W-1:0] wr_bucket1;
    logic [       2*EPOCH_W-1:0] wr_fill;
    logic [       2*EPOCH_W-1:0] wr_rpl;
    logic [                 1:0] wr_wrapped;
    logic [      2*SQ_PTR_W-1:0] wr_bound;
    logic [        2*GIDX_W-1:0] wr_gran0;
    logic [        2*GIDX_W-1:0] wr_gran1;
    logic [                 1:0] wr_gran1_en;
    logic                        ev_fill_valid;
    logic [      `NB_MSHR_W-1:0] ev_fill_mshr;
    logic                        walk_done;
    logic                        sq_res_valid;
    logic [        SQ_PTR_W-1:0] sq_res_ptr;
    logic                        sq_data_valid;
    logic [        SQ_IDX_W-1:0] sq_data_idx;
    logic                        any_wrap;
    logic [                 3:0] win_valid;
    logic [                 3:0] win_done;
    logic [                 3:0] win_nocheck;
    logic [                 3:0] win_reord;
    logic [                 3:0] win_unres;
    logic [                 3:0] win_wrapped;
    logic [                 3:0] win_split;
    logic [       4*EPOCH_W-1:0] win_snoop0;
    logic [       4*EPOCH_W-1:0] win_snoop1;
    logic [  4*`NB_BUCKET_W-1:0] win_bucket0;
    logic [  4*`NB_BUCKET_W-1:0] win_bucket1;
    logic [       4*EPOCH_W-1:0] win_fill;
    logic [       4*EPOCH_W-1:0] win_rpl;
    logic [      4*SQ_PTR_W-1:0] win_sq_pos;
    logic [      4*SQ_PTR_W-1:0] win_bound;
    logic [        4*GIDX_W-1:0] win_gran0;
    logic [        4*GIDX_W-1:0] win_gran1;
    logic [                 3:0] win_gran1_en;
    logic [        4*GTAG_W-1:0] win_tag0;
    logic [        4*GTAG_W-1:0] win_tag1;
    logic [       `NB_TAG_W-1:0] det_tag;
    logic [        `NB_PA_W-1:0] det_pa;
    logic [      `NB_LINE_W-1:0] det_pa_hi;
    logic [      `NB_SIZE_W-1:0] det_size;
    logic                        det_signed;
    logic [        SQ_PTR_W-1:0] det_sq_pos;
    logic [  `NB_SSIT_IDX_W-1:0] det_ssit;
    logic [  `NB_SSIT_IDX_W-1:0] det_unres_ssit;
    logic                        val_rd_en;
    logic [        LQ_IDX_W-1:0] val_rd_idx;
    logic [        `NB_XLEN-1:0] val_rd_data;
    logic                        hd_valid;
    logic [       `NB_TAG_W-1:0] hd_tag;
    logic [        `NB_OP_W-1:0] hd_op;
    logic [      `NB_FUNC_W-1:0] hd_func;
    logic [      `NB_SIZE_W-1:0] hd_size;
    logic                        hd_signed;
    logic                        hd_aq;
    logic                        hd_rl;
    logic [        `NB_PA_W-1:0] hd_pa;
    logic                        hd_io;
    logic                        hd_wait;
    logic                        hd_fault;
    logic                        hop_done;
    logic [                 2:0] cnt_ld_commit;
    logic                        cnt_wait_st;
    logic                        cnt_pred;
    logic                        cnt_l1_retry;
    logic                        cnt_l1_miss;
    logic                        cnt_tlb_miss;

    nb_lsu_load_queue #(
        .LQ_DEPTH  (LQ_DEPTH),
        .SQ_DEPTH  (SQ_DEPTH),
        .EPOCH_W   (EPOCH_W),
        .GRAN_SET_W(GRAN_SET_W)
    ) u_dut (
        .clk           (clk),
        .rst           (dut_rst),
        .alloc_valid   (alloc_valid),
        .alloc_idx     (alloc_idx),
        .alloc_sq_pos  (alloc_sq_pos),
        .alloc_tag     (alloc_tag),
        .alloc_op      (alloc_op),
        .alloc_func    (alloc_func),
        .alloc_size    (alloc_size),
        .alloc_signed  (alloc_signed),
        .alloc_aq      (alloc_aq),
        .alloc_rl      (alloc_rl),
        .alloc_ssit    (alloc_ssit),
        .pred_valid    (pred_valid),
        .pred_lq_idx   (pred_lq_idx),
        .pred_sq_ptr   (pred_sq_ptr),
        .head_ptr      (head_ptr),
        .tail_ptr      (tail_ptr),
        .commit_n      (commit_n),
        .sq_head_ptr   (sq_head_ptr),
        .head_tag      (head_tag),
        .flush_valid   (flush_valid),
        .flush_tag     (flush_tag),
        .flush_keep    (flush_keep),
        .head_tags     (head_tags),
        .head_valid    (head_valid),
        .chk_ptr       (chk_ptr),
        .ready_n       (ready_n),
        .l0_idx        (l0_idx),
        .l0_size       (l0_size),
        .l0_signed     (l0_signed),
        .l0_op         (l0_op),
        .l0_sq_pos     (l0_sq_pos),
        .l0_pred_valid (l0_pred_valid),
        .l0_pred_sq    (l0_pred_sq),
        .rei_valid     (rei_valid),
        .rei_idx       (rei_idx),
        .rei_tag       (rei_tag),
        .rei_va        (rei_va),
        .rei_size      (rei_size),
        .rei_signed    (rei_signed),
        .rei_op        (rei_op),
        .rei_sq_pos    (rei_sq_pos),
        .rei_accept    (rei_accept),
        .wr_valid      (wr_valid),
        .wr_idx        (wr_idx),
        .wr_done       (wr_done),
        .wr_fault      (wr_fault),
        .wr_wake       (wr_wake),
        .wr_wake_id    (wr_wake_id),
        .wr_wake_data  (wr_wake_data),
        .wr_wake_now   (wr_wake_now),
        .wr_va         (wr_va),
        .wr_pa         (wr_pa),
        .wr_pa_hi      (wr_pa_hi),
        .wr_split      (wr_split),
        .wr_io         (wr_io),
        .wr_value      (wr_value),
        .wr_unres      (wr_unres),
        .wr_unres_ssit (wr_unres_ssit),
        .wr_snoop0     (wr_snoop0),
        .wr_snoop1     (wr_snoop1),
        .wr_bucket0    (wr_bucket0),
        .wr_bucket1    (wr_bucket1),
        .wr_fill       (wr_fill),
        .wr_rpl        (wr_rpl),
        .wr_wrapped    (wr_wrapped),
        .wr_bound      (wr_bound),
        .wr_gran0      (wr_gran0),
        .wr_gran1      (wr_gran1),
        .wr_gran1_en   (wr_gran1_en),
        .ev_fill_valid (ev_fill_valid),
        .ev_fill_mshr  (ev_fill_mshr),
        .walk_done     (walk_done),
        .sq_res_valid  (sq_res_valid),
        .sq_res_ptr    (sq_res_ptr),
        .sq_data_valid (sq_data_valid),
        .sq_data_idx   (sq_data_idx),
        .any_wrap      (any_wrap),
        .win_valid     (win_valid),
        .win_done      (win_done),
        .win_nocheck   (win_nocheck),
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
        .win_sq_pos    (win_sq_pos),
        .win_bound     (win_bound),
        .win_gran0     (win_gran0),
        .win_gran1     (win_gran1),
        .win_gran1_en  (win_gran1_en),
        .win_tag0      (win_tag0),
        .win_tag1      (win_tag1),
        .det_tag       (det_tag),
        .det_pa        (det_pa),
        .det_pa_hi     (det_pa_hi),
        .det_size      (det_size),
        .det_signed    (det_signed),
        .det_sq_pos    (det_sq_pos),
        .det_ssit      (det_ssit),
        .det_unres_ssit(det_unres_ssit),
        .val_rd_en     (val_rd_en),
        .val_rd_idx    (val_rd_idx),
        .val_rd_data   (val_rd_data),
        .hd_valid      (hd_valid),
        .hd_tag        (hd_tag),
        .hd_op         (hd_op),
        .hd_func       (hd_func),
        .hd_size       (hd_size),
        .hd_signed     (hd_signed),
        .hd_aq         (hd_aq),
        .hd_rl         (hd_rl),
        .hd_pa         (hd_pa),
        .hd_io         (hd_io),
        .hd_wait       (hd_wait),
        .hd_fault      (hd_fault),
        .hop_done      (hop_done),
        .cnt_ld_commit (cnt_ld_commit),
        .cnt_wait_st   (cnt_wait_st),
        .cnt_pred      (cnt_pred),
        .cnt_l1_retry  (cnt_l1_retry),
        .cnt_l1_miss   (cnt_l1_miss),
        .cnt_tlb_miss  (cnt_tlb_miss)
    );

    // ========================================================================
    // Reference model state
    // ========================================================================
    typedef struct {
        bit                valid;
        bit [7:0]          tag;
        int                op;
        bit [7:0]          func;
        bit [1:0]          size;
        bit                sgn;
        bit                aq;
        bit                rl;
        bit [10:0]         ssit;
        int                sq_pos;
        bit                pred_valid;
        int                pred_sq;
        int                exe;
        bit                fault;
        int                cause;
        int                wake_id;
        bit                wake_data;
        int                pipe;
        int                park_cycle;
        bit                written;
        bit [63:0]         va;
        bit [47:0]         pa;
        bit [41:0]         pa_hi;
        bit                split;
        bit                io;
        bit                unres;
        bit [10:0]         unres_ssit;
        bit                reord;
        bit                wrapped;
        bit [EPOCH_W-1:0]  snoop0;
        bit [EPOCH_W-1:0]  snoop1;
        bit [BUCKET_W-1:0] bucket0;
        bit [BUCKET_W-1:0] bucket1;
        bit [EPOCH_W-1:0]  fill;
        bit [EPOCH_W-1:0]  rpl;
        bit [63:0]         value;
        bit                has_value;
        bit                in_pipe;
        bit                issued;
        int                bound;
        bit [GIDX_W-1:0]   gran0;
        bit [GIDX_W-1:0]   gran1;
        bit                gran1_en;
    } entry_t;

    typedef struct {
        bit                valid;
        int                idx;
        bit                done;
        bit                fault;
        int                wake;
        int                wake_id;
        bit                wake_data;
        bit                wake_now;
        bit [63:0]         va;
        bit [47:0]         pa;
        bit [41:0]         pa_hi;
        bit                split;
        bit                io;
        bit [63:0]         value;
        bit                unres;
        bit [10:0]         unres_ssit;
        bit [EPOCH_W-1:0]  snoop0;
        bit [EPOCH_W-1:0]  snoop1;
        bit [BUCKET_W-1:0] bucket0;
        bit [BUCKET_W-1:0] bucket1;
        bit [EPOCH_W-1:0]  fill;
        bit [EPOCH_W-1:0]  rpl;
        bit                wrapped;
        int                bound;
        bit [GIDX_W-1:0]   gran0;
        bit [GIDX_W-1:0]   gran1;
        bit                gran1_en;
    } write_t;

    entry_t        m                [LQ_DEPTH];
    int            m_head;
    int            m_tail;
    int            m_ord;
    int            m_tail_port;
    bit            m_recover;
    int            m_chk;
    int            m_sq_head;
    int            m_sq_prev;
    bit            m_rei_valid      [       2];
    int            m_rei_idx        [       2];
    bit     [ 7:0] next_tag;
    int            cycle;
    bit            flush_last;

    // pipe stages L1, L2, L3 per pipe: entry index or -1
    int            stage            [       2] [3];

    // slots allocated in the previous cycle, for the prediction write
    int            prev_alloc_n;
    int            prev_alloc_idx   [       4];

    // premature value read in flight
    bit            rd_pending;
    bit     [63:0] rd_expect;

    write_t        wr               [       2];

    // stimulus of the current cycle
    bit            do_flush;
    int            flush_age_v;
    int            commit_v;
    bit            issue_v          [       2];
    int            issue_idx        [       2];
    bit            moved_sq;
    int            sq_head_next;
    bit            in_order;
    bit            calm;

    // coverage of the interesting cases
    int            cov_park_same;
    int            cov_park_now;
    int            cov_wake_after;
    int            cov_pair_inorder;
    int            cov_reord;
    int            cov_reord_lag;
    int            cov_flush;
    int            cov_rei;
    int            cov_retry_timer;
    int            cov_full;
    int            cov_pred_bypass;
    int            cov_bound;
    int            cov_rei_older;

    // ========================================================================
    // Pointer and age functions
    // ========================================================================
    function automatic int ptr_add(int ptr, int n);
        return (ptr + n) % (2 * LQ_DEPTH);
    endfunction

    function automatic int ptr_dist(int a, int b);
        return (a - b + 2 * LQ_DEPTH) % (2 * LQ_DEPTH);
    endfunction

    function automatic logic [LQ_PTR_W-1:0] ptr_enc(int ptr);
        logic [LQ_PTR_W-1:0] v;
        v[LQ_IDX_W]     = (ptr >= LQ_DEPTH);
        v[LQ_IDX_W-1:0] = ptr % LQ_DEPTH;
        return v;
    endfunction

    function automatic int sq_add(int ptr, int n);
        return (ptr + n + 2 * SQ_DEPTH) % (2 * SQ_DEPTH);
    endfunction

    function automatic logic [SQ_PTR_W-1:0] sq_enc(int ptr);
        logic [SQ_PTR_W-1:0] v;
        v[SQ_IDX_W]     = (ptr >= SQ_DEPTH);
        v[SQ_IDX_W-1:0] = ptr % SQ_DEPTH;
        return v;
    endfunction

    function automatic int sq_dec(logic [SQ_PTR_W-1:0] v);
        return v[SQ_IDX_W] * SQ_DEPTH + v[SQ_IDX_W-1:0];
    endfunction

    // store w has left once the head is past it
    function automatic bit sq_left(int w);
        int d;
        d = (m_sq_head - w + 2 * SQ_DEPTH) % (2 * SQ_DEPTH);
        return (d >= 1) && (d <= SQ_DEPTH);
    endfunction

    function automatic int age(bit [7:0] t);
        return int'(8'(t - head_tag));
    endfunction

    function automatic int count();
        return ptr_dist(m_tail, m_head);
    endfunction

    function automatic int offset(int i);
        return (i - (m_head % LQ_DEPTH) + LQ_DEPTH) % LQ_DEPTH;
    endfunction

    function automatic int at(int offset);
        return (m_head + offset) % (2 * LQ_DEPTH) % LQ_DEPTH;
    endfunction

    function automatic bit executed(int i);
        return m[i].exe == EXE_DONE;
    endfunction

    function automatic bit head_op(int op);
        return (op == `NB_OP_SC) || (op == `NB_OP_AMO) || (op == `NB_OP_FENCE) ||
               (op == `NB_OP_FENCE_TSO);
    endfunction

    task automatic fail(string what);
        errors++;
        if (errors < 20) begin
            $error("[lq%0d] cycle %0d: %s", LQ_DEPTH, cycle, what);
            if ($test$plusargs("lq_debug")) begin
                $display(
                    "  head %0d tail %0d chk %0d ord %0d commit %0d flush %b age %0d head_tag %0d",
                    m_head, m_tail, m_chk, m_ord, commit_v, flush_valid, flush_age_v, head_tag);
            end
        end
    endtask

    // ========================================================================
    // Stimulus
    // ========================================================================
    task automatic clear_inputs();
        alloc_valid   = '0;
        alloc_idx     = '0;
        alloc_sq_pos  = '0;
        alloc_tag     = '0;
        alloc_op      = '0;
        alloc_func    = '0;
        alloc_size    = '0;
        alloc_signed  = '0;
        alloc_aq      = '0;
        alloc_rl      = '0;
        alloc_ssit    = '0;
        pred_valid    = '0;
        pred_lq_idx   = '0;
        pred_sq_ptr   = '0;
        commit_n      = '0;
        flush_valid   = 1'b0;
        flush_tag     = '0;
        l0_idx        = '0;
        rei_accept    = '0;
        wr_valid      = '0;
        wr_idx        = '0;
        wr_done       = '0;
        wr_fault      = '0;
        wr_wake       = '0;
        wr_wake_id    = '0;
        wr_wake_data  = '0;
        wr_wake_now   = '0;
        wr_va         = '0;
        wr_pa         = '0;
        wr_pa_hi      = '0;
        wr_split      = '0;
        wr_io         = '0;
        wr_value      = '0;
        wr_unres      = '0;
        wr_unres_ssit = '0;
        wr_snoop0     = '0;
        wr_snoop1     = '0;
        wr_bucket0    = '0;
        wr_bucket1    = '0;
        wr_fill       = '0;
        wr_rpl        = '0;
        wr_wrapped    = '0;
        wr_bound      = '0;
        wr_gran0      = '0;
        wr_gran1      = '0;
        wr_gran1_en   = '0;
        ev_fill_valid = 1'b0;
        ev_fill_mshr  = '0;
        walk_done     = 1'b0;
        sq_res_valid  = 1'b0;
        sq_res_ptr    = '0;
        sq_data_valid = 1'b0;
        sq_data_idx   = '0;
        any_wrap      = 1'b0;
        val_rd_en     = 1'b0;
        val_rd_idx    = '0;
        hop_done      = 1'b0;
    endtask

    task automatic drive();
        int n_alloc;
        int free;
        int elig    [$];
        clear_inputs();

        // in-order stretches of hitting loads
        calm        = ((cycle / 400) % 3 == 2);

        head_ptr    = ptr_enc(m_head);
        tail_ptr    = ptr_enc(m_tail_port);
        chk_ptr     = ptr_enc(m_chk);
        sq_head_ptr = sq_enc(m_sq_head);
        head_tag    = (count() > 0) ? m[at(0)].tag : next_tag;

        // commit within the checked entries
        commit_v    = 0;
        if (ptr_dist(m_chk, m_head) > 0) begin
            int most;
            most     = ptr_dist(m_chk, m_head);
            most     = (most > 4) ? 4 : most;
            commit_v = $urandom_range(0, most);
        end
        commit_n = 3'(commit_v);

        // flush at a random tag younger than the head entry and every commit
        do_flush = 1'b0;
        if (!flush_last && !calm && ($urandom_range(0, 99) < 3)) begin
            int lo;
            int hi;
            lo = (count() > 0) ? age(m[at((commit_v>0)?commit_v-1 : 0)].tag) + 1 : 1;
            hi = age(next_tag);
            if (hi >= lo) begin
                do_flush    = 1'b1;
                flush_age_v = $urandom_range(lo, hi);
                flush_valid = 1'b1;
                flush_tag   = 8'(head_tag + flush_age_v);
                cov_flush++;
            end
        end

        // store queue head, at most one step a cycle
        moved_sq     = ($urandom_range(0, 99) < 30);
        sq_head_next = moved_sq ? sq_add(m_sq_head, 1) : m_sq_head;

        // random events
        if ($urandom_range(0, 99) < 15) begin
            ev_fill_valid = 1'b1;
            ev_fill_mshr  = 4'($urandom_range(0, MSHR_IDS - 1));
        end
        walk_done = ($urandom_range(0, 99) < 5);
        if ($urandom_range(0, 99) < 15) begin
            sq_res_valid = 1'b1;
            sq_res_ptr   = sq_enc(sq_add(m_sq_head, $urandom_range(0, 4)));
        end
        if ($urandom_range(0, 99) < 15) begin
            sq_data_valid = 1'b1;
            sq_data_idx   = SQ_IDX_W'(sq_add(m_sq_head, $urandom_range(0, 4)) % SQ_DEPTH);
        end
        any_wrap = ($urandom_range(0, 199) == 0);

        // re-issue accept
        for (int p = 0; p < 2; p++) begin
            rei_accept[p] = ($urandom_range(0, 99) < 75);
        end

        // new issue at L0 where no re-issue is offered
        for (int p = 0; p < 2; p++) begin
            issue_v[p] = 1'b0;
        end
        elig.delete();
        for (int o = 0; o < count(); o++) begin
            int i;
            i = at(o);
            if (m[i].valid && ((m[i].op == `NB_OP_LOAD) || (m[i].op == `NB_OP_LR)) &&
                (m[i].exe == EXE_PEND) && !m[i].in_pipe && !m[i].issued) begin
                elig.push_back(i);
            end
        end
        in_order = calm || ($urandom_range(0, 99) < 40);
        for (int p = 0; p < 2; p++) begin
            if (!m_rei_valid[p] && !do_flush && (elig.size() > 0) && ($urandom_range(
                    0, 99
                ) < 80)) begin
                int pick;
                pick         = in_order ? 0 : $urandom_range(0, elig.size() - 1);
                issue_v[p]   = 1'b1;
                issue_idx[p] = elig[pick];
                elig.delete(pick);
                l0_idx[p*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(issue_idx[p]);
            end
        end

        // prediction write for last cycle's allocation
        for (int s = 0; s < prev_alloc_n; s++) begin
            if ($urandom_range(0, 99) < 50) begin
                pred_valid[s]                     = 1'b1;
                pred_lq_idx[s*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(prev_alloc_idx[s]);
                pred_sq_ptr[s*SQ_PTR_W+:SQ_PTR_W] = SQ_PTR_W'($urandom);
            end
        end

        // L3 writes
        for (int p = 0; p < 2; p++) begin
            int i;
            wr[p].valid = 1'b0;
            i           = stage[p][2];
            if ((i >= 0) && !(do_flush && (age(m[i].tag) >= flush_age_v))) begin
                int roll;
                wr[p].valid      = 1'b1;
                wr[p].idx        = i;
                wr[p].done       = 1'b0;
                wr[p].fault      = 1'b0;
                wr[p].wake       = `NB_WAKE_NONE;
                wr[p].wake_id    = 0;
                wr[p].wake_data  = 1'b0;
                wr[p].wake_now   = 1'b0;
                wr[p].va         = {$urandom, $urandom};
                wr[p].pa         = {$urandom, $urandom};
                wr[p].pa_hi      = {$urandom, $urandom};
                wr[p].split      = $urandom_range(0, 9) == 0;
                wr[p].io         = 1'b0;
                wr[p].value      = {$urandom, $urandom};
                wr[p].unres      = $urandom_range(0, 3) == 0;
                wr[p].unres_ssit = $urandom;
                wr[p].snoop0     = $urandom;
                wr[p].snoop1     = $urandom;
                wr[p].bucket0    = $urandom;
                wr[p].bucket1    = $urandom;
                wr[p].fill       = $urandom;
                wr[p].rpl        = $urandom;
                wr[p].wrapped    = $urandom_range(0, 19) == 0;
                wr[p].bound      = wr[p].unres ? $urandom_range(1, SQ_DEPTH) : 0;
                wr[p].gran0      = $urandom;
                wr[p].gran1      = $urandom;
                wr[p].gran1_en   = $urandom_range(0, 1);
                roll             = $urandom_range(0, 99);
                if (m[i].op == `NB_OP_LR) begin
                    if (roll < 10) begin
                        wr[p].fault = 1'b1;
                    end else begin
                        wr[p].wake = `NB_WAKE_HEAD;
                    end
                end else if (calm || (roll < 50)) begin
                    wr[p].done = 1'b1;
                end else if (roll < 54) begin
                    wr[p].fault = 1'b1;
                end else if (roll < 57) begin
                    wr[p].wake = `NB_WAKE_HEAD;
                    wr[p].io   = 1'b1;
                end else begin
                    wr[p].wake     = $urandom_range(`NB_WAKE_L1_MISS, `NB_WAKE_PRED);
                    wr[p].wake_now = ($urandom_range(0, 99) < 10);
                    case (wr[p].wake)
                        `NB_WAKE_L1_MISS: begin
                            wr[p].wake_id = $urandom_range(0, MSHR_IDS - 1);
                            if ($urandom_range(0, 99) < 25) begin
                                ev_fill_valid = 1'b1;
                                ev_fill_mshr  = 4'(wr[p].wake_id);
                            end
                        end
                        `NB_WAKE_L1_RETRY: begin
                            wr[p].wake_id = $urandom_range(0, 2 * SQ_DEPTH - 1);
                        end
                        `NB_WAKE_TLB: begin
                            if ($urandom_range(0, 99) < 20) begin
                                walk_done = 1'b1;
                            end
                        end
                        `NB_WAKE_STORE: begin
                            wr[p].wake_data = $urandom_range(0, 1);
                            if (wr[p].wake_data) begin
                                wr[p].wake_id = sq_add(m_sq_head, $urandom_range(0, 4));
                                if ($urandom_range(0, 99) < 25) begin
                                    sq_data_valid = 1'b1;
                                    sq_data_idx   = SQ_IDX_W'(wr[p].wake_id % SQ_DEPTH);
                                end
                            end else begin
                                wr[p].wake_id = sq_add(m_sq_head, int'($urandom_range(0, 4)) - 1);
                            end
                        end
                        default: begin
                            wr[p].wake_id = sq_add(m_sq_head, int'($urandom_range(0, 4)) - 1);
                            if ($urandom_range(0, 99) < 25) begin
                                sq_res_valid = 1'b1;
                                sq_res_ptr   = sq_enc(wr[p].wake_id);
                            end
                        end
                    endcase
                end
            end
        end

        // store queue head as the load queue sees it this cycle
        m_sq_prev   = m_sq_head;
        m_sq_head   = sq_head_next;
        sq_head_ptr = sq_enc(m_sq_head);

        // The pipe sets wake-now when the store it waits for had already
        // left before this cycle.
        for (int p = 0; p < 2; p++) begin
            if (wr[p].valid && (wr[p].wake == `NB_WAKE_STORE || wr[p].wake == `NB_WAKE_PRED) &&
                !wr[p].wake_data && sq_left(
                    wr[p].wake_id
                ) && !(moved_sq && (wr[p].wake_id == m_sq_prev))) begin
                wr[p].wake_now = 1'b1;
            end
        end

        for (int p = 0; p < 2; p++) begin
            if (wr[p].valid) begin
                wr_valid[p] = 1'b1;
                wr_idx[p*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(wr[p].idx);
                wr_done[p] = wr[p].done;
                wr_fault[p] = wr[p].fault;
                wr_wake[p*`NB_WAKE_W+:`NB_WAKE_W] = 3'(wr[p].wake);
                wr_wake_id[p*SQ_PTR_W+:SQ_PTR_W]              = (wr[p].wake == `NB_WAKE_L1_MISS ||
                                                                 wr[p].wake == `NB_WAKE_L1_RETRY) ?
                                                                SQ_PTR_W'(wr[p].wake_id) :
                                                                sq_enc(wr[p].wake_id);
                wr_wake_data[p] = wr[p].wake_data;
                wr_wake_now[p] = wr[p].wake_now;
                wr_va[p*64+:64] = wr[p].va;
                wr_pa[p*48+:48] = wr[p].pa;
                wr_pa_hi[p*42+:42] = wr[p].pa_hi;
                wr_split[p] = wr[p].split;
                wr_io[p] = wr[p].io;
                wr_value[p*64+:64] = wr[p].value;
                wr_unres[p] = wr[p].unres;
                wr_unres_ssit[p*11+:11] = wr[p].unres_ssit;
                wr_snoop0[p*EPOCH_W+:EPOCH_W] = wr[p].snoop0;
                wr_snoop1[p*EPOCH_W+:EPOCH_W] = wr[p].snoop1;
                wr_bucket0[p*BUCKET_W+:BUCKET_W] = wr[p].bucket0;
                wr_bucket1[p*BUCKET_W+:BUCKET_W] = wr[p].bucket1;
                wr_fill[p*EPOCH_W+:EPOCH_W] = wr[p].fill;
                wr_rpl[p*EPOCH_W+:EPOCH_W] = wr[p].rpl;
                wr_wrapped[p] = wr[p].wrapped;
                wr_bound[p*SQ_PTR_W+:SQ_PTR_W] = SQ_PTR_W'(wr[p].bound);
                wr_gran0[p*GIDX_W+:GIDX_W] = wr[p].gran0;
                wr_gran1[p*GIDX_W+:GIDX_W] = wr[p].gran1;
                wr_gran1_en[p] = wr[p].gran1_en;
            end
        end

        // head engine
        if ((count() > 0) && hd_wait_model() && ($urandom_range(0, 99) < 30)) begin
            hop_done = 1'b1;
        end

        // allocation, never in or right after a flush cycle
        n_alloc = 0;
        free    = LQ_DEPTH - count();
        if (free == 0) begin
            cov_full++;
        end
        if (!do_flush && !flush_last && (age(next_tag) < 200)) begin
            int most;
            most    = (free > 4) ? 4 : free;
            n_alloc = $urandom_range(0, most);
            if ($urandom_range(0, 3) == 0) begin
                n_alloc = 0;
            end
        end
        for (int s = 0; s < n_alloc; s++) begin
            int roll;
            int op;
            roll = $urandom_range(0, 99);
            op = (calm || (roll < 75)) ? `NB_OP_LOAD : (roll < 80) ? `NB_OP_LR :
                 (roll < 85) ? `NB_OP_SC : (roll < 90) ? `NB_OP_AMO :
                 (roll < 95) ? `NB_OP_FENCE : `NB_OP_FENCE_TSO;
            next_tag = next_tag + 8'($urandom_range(0, 1));
            alloc_valid[s] = 1'b1;
            alloc_idx[s*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'((m_tail + s) % LQ_DEPTH);
            alloc_sq_pos[s*SQ_PTR_W+:SQ_PTR_W] = SQ_PTR_W'($urandom);
            alloc_tag[s*8+:8] = next_tag;
            alloc_op[s*3+:3] = 3'(op);
            alloc_func[s*8+:8] = 8'($urandom);
            alloc_size[s*2+:2] = 2'($urandom);
            alloc_signed[s] = $urandom_range(0, 1);
            alloc_aq[s] = $urandom_range(0, 1);
            alloc_rl[s] = $urandom_range(0, 1);
            alloc_ssit[s*11+:11] = 11'($urandom);
            next_tag = next_tag + 8'd1;
        end

        // premature value read of a done load
        if ($urandom_range(0, 99) < 30) begin
            int o;
            int i;
            if (count() > 0) begin
                o = $urandom_range(0, count() - 1);
                i = at(o);
                if ((m[i].exe == EXE_DONE) && m[i].has_value) begin
                    val_rd_en  = 1'b1;
                    val_rd_idx = LQ_IDX_W'(i);
                end
            end
        end
    endtask

    function automatic bit hd_wait_model();
        int i;
        i = at(0);
        return m[i].valid && ((head_op(
            m[i].op
        ) && (m[i].exe != EXE_DONE)) || ((m[i].exe == EXE_PARK) && (m[i].cause == `NB_WAKE_HEAD)));
    endfunction

    // ========================================================================
    // Wake rules
    // ========================================================================
    function automatic bit wakes(int cause, int id, bit on_data, int parked_at);
        case (cause)
            `NB_WAKE_L1_MISS:  return ev_fill_valid && (ev_fill_mshr == 4'(id));
            `NB_WAKE_L1_RETRY: return ev_fill_valid || (cycle - parked_at == 16);
            `NB_WAKE_TLB:      return walk_done;
            `NB_WAKE_STORE: begin
                if (on_data) begin
                    return sq_data_valid && (int'(sq_data_idx) == id % SQ_DEPTH);
                end
                return sq_left(id);
            end
            `NB_WAKE_PRED: begin
                return flush_valid || (sq_res_valid && (sq_dec(sq_res_ptr) == id)) || sq_left(id);
            end
            default:           return 1'b0;
        endcase
    endfunction

    // ========================================================================
    // Output checks against the model, before the clock edge
    // ========================================================================
    task automatic check();
        // kept entries, counted in the cycle after a flush
        if (m_recover && (flush_keep != count()))
            fail($sformatf("flush_keep %0d, model %0d", flush_keep, count()));

        // head entries and counts
        for (int k = 0; k < 4; k++) begin
            bit v;
            v = (k < count());
            if (head_valid[k] !== v) fail($sformatf("head_valid[%0d]", k));
            if (v && (head_tags[k*8+:8] !== m[at(k)].tag)) fail($sformatf("head_tags[%0d]", k));
        end
        begin
            int ready;
            int loads;
            ready = ptr_dist(m_chk, m_head) - commit_v;
            ready = (ready > 4) ? 4 : (ready < 0) ? 0 : ready;
            if (ready_n !== ready) fail($sformatf("ready_n %0d, model %0d", ready_n, ready));
            loads = 0;
            for (int k = 0; k < commit_v; k++) begin
                if (m[at(k)].op == `NB_OP_LOAD) loads++;
            end
            if (cnt_ld_commit !== loads) fail("cnt_ld_commit");
        end

        // L0 reads with the prediction bypass
        for (int p = 0; p < 2; p++) begin
            if (issue_v[p]) begin
                int i;
                bit pv;
                int ps;
                i  = issue_idx[p];
                pv = m[i].pred_valid;
                ps = m[i].pred_sq;
                for (int s = 0; s < 4; s++) begin
                    if (pred_valid[s] && (pred_lq_idx[s*LQ_IDX_W+:LQ_IDX_W] == i)) begin
                        pv = 1'b1;
                        ps = pred_sq_ptr[s*SQ_PTR_W+:SQ_PTR_W];
                        cov_pred_bypass++;
                    end
                end
                if (l0_size[p*2+:2] !== m[i].size) fail("l0_size");
                if (l0_signed[p] !== m[i].sgn) fail("l0_signed");
                if (l0_op[p*3+:3] !== m[i].op) fail("l0_op");
                if (l0_sq_pos[p*SQ_PTR_W+:SQ_PTR_W] !== SQ_PTR_W'(m[i].sq_pos)) fail("l0_sq_pos");
                if (l0_pred_valid[p] !== pv) fail("l0_pred_valid");
                if (pv && (l0_pred_sq[p*SQ_PTR_W+:SQ_PTR_W] !== SQ_PTR_W'(ps))) fail("l0_pred_sq");
            end
        end

        // re-issue offer
        for (int p = 0; p < 2; p++) begin
            bit v;
            int i;
            i = m_rei_idx[p];
            // the offer stays up in a flush cycle, and the pipe drops it by tag
            v = m_rei_valid[p];
            if (rei_valid[p] !== v) begin
                fail($sformatf("rei_valid[%0d] %b, model %b", p, rei_valid[p], v));
            end else if (v) begin
                if (rei_idx[p*LQ_IDX_W+:LQ_IDX_W] !== i)
                    fail($sformatf(
                         "rei_idx[%0d] %0d, model %0d", p, rei_idx[p*LQ_IDX_W+:LQ_IDX_W], i));
                if (rei_tag[p*8+:8] !== m[i].tag) fail("rei_tag");
                if (rei_va[p*64+:64] !== m[i].va) fail("rei_va");
                if (rei_size[p*2+:2] !== m[i].size) fail("rei_size");
                if (rei_signed[p] !== m[i].sgn) fail("rei_signed");
                if (rei_op[p*3+:3] !== m[i].op) fail("rei_op");
                if (rei_sq_pos[p*SQ_PTR_W+:SQ_PTR_W] !== SQ_PTR_W'(m[i].sq_pos)) fail("rei_sq_pos");
            end
        end

        // check window and detail
        for (int k = 0; k < 4; k++) begin
            int i;
            bit v;
            // the window follows the tail port, which moves back a cycle late
            v = (ptr_dist(m_chk, m_head) + k < ptr_dist(m_tail_port, m_head));
            i = (m_chk + k) % (2 * LQ_DEPTH) % LQ_DEPTH;
            if (win_valid[k] !== v) fail($sformatf("win_valid[%0d]", k));
            if (v) begin
                if (win_done[k] !== executed(i)) fail($sformatf("win_done[%0d]", k));
                if (win_sq_pos[k*SQ_PTR_W+:SQ_PTR_W] !== SQ_PTR_W'(m[i].sq_pos))
                    fail($sformatf("win_sq_pos[%0d]", k));
                if (executed(i)) begin
                    bit nocheck;
                    nocheck = (m[i].op != `NB_OP_LOAD) || m[i].io || m[i].fault;
                    if (win_nocheck[k] !== nocheck) fail($sformatf("win_nocheck[%0d]", k));
                    if (m[i].written) begin
                        if (win_reord[k] !== m[i].reord)
                            fail($sformatf("win_reord[%0d] %b model %b", k, win_reord[k], m[i].reord
                                 ));
                        if (win_unres[k] !== m[i].unres) fail("win_unres");
                        if (win_split[k] !== m[i].split) fail("win_split");
                        if (win_snoop0[k*EPOCH_W+:EPOCH_W] !== m[i].snoop0) fail("win_snoop0");
                        if (win_snoop1[k*EPOCH_W+:EPOCH_W] !== m[i].snoop1) fail("win_snoop1");
                        if (win_bucket0[k*BUCKET_W+:BUCKET_W] !== m[i].bucket0) fail("win_bucket0");
                        if (win_bucket1[k*BUCKET_W+:BUCKET_W] !== m[i].bucket1) fail("win_bucket1");
                        if (win_fill[k*EPOCH_W+:EPOCH_W] !== m[i].fill) fail("win_fill");
                        if (win_rpl[k*EPOCH_W+:EPOCH_W] !== m[i].rpl) fail("win_rpl");
                        if (win_bound[k*SQ_PTR_W+:SQ_PTR_W] !== SQ_PTR_W'(m[i].bound))
                            fail($sformatf("win_bound[%0d]", k));
                        if (win_gran0[k*GIDX_W+:GIDX_W] !== m[i].gran0) fail("win_gran0");
                        if (win_gran1[k*GIDX_W+:GIDX_W] !== m[i].gran1) fail("win_gran1");
                        if (win_gran1_en[k] !== m[i].gran1_en) fail("win_gran1_en");
                        if (win_tag0[k*GTAG_W+:GTAG_W] !== m[i].pa[3+GIDX_W+:GTAG_W])
                            fail($sformatf("win_tag0[%0d]", k));
                        if (win_tag1[k*GTAG_W+:GTAG_W] !== m[i].pa_hi[GIDX_W-3+:GTAG_W])
                            fail($sformatf("win_tag1[%0d]", k));
                        if (m[i].unres) cov_bound++;
                    end
                    if (win_wrapped[k] !== m[i].wrapped) begin
                        fail($sformatf("win_wrapped[%0d]", k));
                    end
                end
                if (k == 0) begin
                    if (det_tag !== m[i].tag) fail("det_tag");
                    if (det_size !== m[i].size) fail("det_size");
                    if (det_signed !== m[i].sgn) fail("det_signed");
                    if (det_sq_pos !== SQ_PTR_W'(m[i].sq_pos)) fail("det_sq_pos");
                    if (det_ssit !== m[i].ssit) fail("det_ssit");
                    if (m[i].written) begin
                        if (det_pa !== m[i].pa) fail("det_pa");
                        if (det_pa_hi !== m[i].pa_hi) fail("det_pa_hi");
                        if (det_unres_ssit !== m[i].unres_ssit) fail("det_unres_ssit");
                    end
                end
            end
        end

        // head op
        if (hd_valid !== (count() > 0)) fail("hd_valid");
        if (count() > 0) begin
            int i;
            i = at(0);
            if (hd_tag !== m[i].tag) fail("hd_tag");
            if (hd_op !== m[i].op) fail("hd_op");
            if (hd_func !== m[i].func) fail("hd_func");
            if (hd_size !== m[i].size) fail("hd_size");
            if (hd_signed !== m[i].sgn) fail("hd_signed");
            if (hd_aq !== m[i].aq) fail("hd_aq");
            if (hd_rl !== m[i].rl) fail("hd_rl");
            if (hd_wait !== hd_wait_model()) fail("hd_wait");
            if (hd_fault !== m[i].fault) fail("hd_fault");
            if (m[i].written) begin
                if (hd_pa !== m[i].pa) fail("hd_pa");
                if (hd_io !== m[i].io) fail("hd_io");
            end
        end

        // parked-cause counters
        begin
            bit [4:0] on;
            on = '0;
            for (int i = 0; i < LQ_DEPTH; i++) begin
                if (m[i].valid && (m[i].exe == EXE_PARK)) begin
                    on[0] |= (m[i].cause == `NB_WAKE_STORE);
                    on[1] |= (m[i].cause == `NB_WAKE_PRED);
                    on[2] |= (m[i].cause == `NB_WAKE_L1_RETRY);
                    on[3] |= (m[i].cause == `NB_WAKE_L1_MISS);
                    on[4] |= (m[i].cause == `NB_WAKE_TLB);
                end
            end
            if ({cnt_tlb_miss, cnt_l1_miss, cnt_l1_retry, cnt_pred, cnt_wait_st} !== on) begin
                fail("parked-cause counters");
            end
        end

        // premature value read of the last cycle
        if (rd_pending && (val_rd_data !== rd_expect)) begin
            fail($sformatf("val_rd_data %h, model %h", val_rd_data, rd_expect));
        end
    endtask

    // ========================================================================
    // Model step at the clock edge
    // ========================================================================
    task automatic step();
        entry_t nx        [LQ_DEPTH];
        bit     exec_now  [LQ_DEPTH];
        bit     other_exec[       2] [LQ_DEPTH];
        bit     take      [       2];
        int     took_idx  [       2];
        int     pick      [       2];
        bit     older     [       2];
        int     keep;
        int     new_tail;

        nx = m;
        for (int i = 0; i < LQ_DEPTH; i++) begin
            exec_now[i]      = 1'b0;
            other_exec[0][i] = 1'b0;
            other_exec[1][i] = 1'b0;
        end
        for (int p = 0; p < 2; p++) begin
            if (wr[p].valid && (wr[p].done || wr[p].fault)) begin
                exec_now[wr[p].idx]        = 1'b1;
                other_exec[1-p][wr[p].idx] = 1'b1;
            end
        end
        if (hop_done) begin
            exec_now[at(0)] = 1'b1;
        end

        // wake of parked entries
        for (int i = 0; i < LQ_DEPTH; i++) begin
            if (m[i].valid && (m[i].exe == EXE_PARK) && wakes(
                    m[i].cause, m[i].wake_id, m[i].wake_data, m[i].park_cycle
                )) begin
                nx[i].exe = EXE_WOKEN;
                cov_wake_after++;
                if ((m[i].cause == `NB_WAKE_L1_RETRY) && (cycle - m[i].park_cycle == 16)) begin
                    cov_retry_timer++;
                end
            end
        end

        // re-issue register
        for (int p = 0; p < 2; p++) begin
            bit gone;
            gone    = m_rei_valid[p] && flush_valid && (age(m[m_rei_idx[p]].tag) >= flush_age_v);
            take[p] = m_rei_valid[p] && !gone && rei_accept[p];
            pick[p] = -1;
            for (int o = 0; o < count(); o++) begin
                int i;
                i = at(o);
                if ((pick[p] < 0) && (m[i].exe == EXE_WOKEN) && (m[i].pipe == p) &&
                    !(m_rei_valid[p] && (m_rei_idx[p] == i))) begin
                    pick[p] = i;
                end
            end
            took_idx[p] = m_rei_idx[p];
            // an offer not taken gives way to an older woken entry
            older[p] = m_rei_valid[p] && !take[p] && (pick[p] >= 0) &&
                       (offset(pick[p]) < offset(m_rei_idx[p]));
            if (older[p] && !flush_valid) cov_rei_older++;
            if (take[p]) begin
                nx[m_rei_idx[p]].exe     = EXE_PEND;
                nx[m_rei_idx[p]].in_pipe = 1'b1;
                cov_rei++;
            end
            if (!flush_valid && (pick[p] >= 0) && (!m_rei_valid[p] || take[p] || older[p])) begin
                m_rei_valid[p] = 1'b1;
                m_rei_idx[p]   = pick[p];
            end else if (take[p] || gone) begin
                m_rei_valid[p] = 1'b0;
            end
        end

        // head op completion
        if (hop_done) begin
            nx[at(0)].exe = EXE_DONE;
        end

        // L3 writes, with the reordered flag
        for (int p = 0; p < 2; p++) begin
            if (wr[p].valid) begin
                int i;
                bit older_open;
                bit run;
                bit reord;
                i                = wr[p].idx;
                nx[i].in_pipe    = 1'b0;
                nx[i].written    = 1'b1;
                nx[i].va         = wr[p].va;
                nx[i].pa         = wr[p].pa;
                nx[i].pa_hi      = wr[p].pa_hi;
                nx[i].split      = wr[p].split;
                nx[i].io         = wr[p].io;
                nx[i].unres      = wr[p].unres;
                nx[i].unres_ssit = wr[p].unres_ssit;
                nx[i].snoop0     = wr[p].snoop0;
                nx[i].snoop1     = wr[p].snoop1;
                nx[i].bucket0    = wr[p].bucket0;
                nx[i].bucket1    = wr[p].bucket1;
                nx[i].fill       = wr[p].fill;
                nx[i].rpl        = wr[p].rpl;
                nx[i].wrapped    = wr[p].wrapped || any_wrap;
                nx[i].bound      = wr[p].bound;
                nx[i].gran0      = wr[p].gran0;
                nx[i].gran1      = wr[p].gran1;
                nx[i].gran1_en   = wr[p].gran1_en;
                nx[i].pipe       = p;

                // any older entry not executed, the other pipe's write counted
                older_open       = 1'b0;
                for (int o = 0; o < count(); o++) begin
                    int j;
                    j = at(o);
                    if (j == i) break;
                    if (!executed(j) && !other_exec[p][j]) older_open = 1'b1;
                end

                // the ordering pointer looks four entries ahead
                run   = 1'b1;
                reord = 1'b1;
                for (int k = 0; k < 4; k++) begin
                    int j;
                    j = (m_ord + k) % (2 * LQ_DEPTH) % LQ_DEPTH;
                    if ((j == i) && run) reord = 1'b0;
                    run = run && (executed(j) || other_exec[p][j]);
                end
                nx[i].reord = reord;

                if (wr[p].done || wr[p].fault) begin
                    if (older_open && !reord) fail("reordered flag missing");
                    if (reord) cov_reord++;
                    if (reord && !older_open) cov_reord_lag++;
                    if (!reord) begin
                        for (int k = 0; k < 4; k++) begin
                            if (other_exec[p][(m_ord + k) % (2 * LQ_DEPTH) % LQ_DEPTH] &&
                                ((m_ord + k + 1) % (2 * LQ_DEPTH) % LQ_DEPTH == i)) begin
                                cov_pair_inorder++;
                            end
                        end
                    end
                    nx[i].exe   = EXE_DONE;
                    nx[i].fault = wr[p].fault;
                    if (wr[p].done && !wr[p].fault) begin
                        nx[i].value     = wr[p].value;
                        nx[i].has_value = 1'b1;
                    end
                end else begin
                    nx[i].cause      = wr[p].wake;
                    nx[i].wake_id    = wr[p].wake_id;
                    nx[i].wake_data  = wr[p].wake_data;
                    nx[i].park_cycle = cycle;
                    nx[i].exe        = EXE_PARK;
                    if (wr[p].wake != `NB_WAKE_HEAD) begin
                        if (wr[p].wake_now) begin
                            nx[i].exe = EXE_WOKEN;
                            cov_park_now++;
                        end else if (wakes(wr[p].wake, wr[p].wake_id, wr[p].wake_data, cycle)) begin
                            nx[i].exe = EXE_WOKEN;
                            cov_park_same++;
                        end
                    end
                end
            end
        end

        // wrapped flag of executed entries
        if (any_wrap) begin
            for (int i = 0; i < LQ_DEPTH; i++) begin
                if (m[i].valid && executed(i)) nx[i].wrapped = 1'b1;
            end
        end

        // prediction
        for (int s = 0; s < 4; s++) begin
            if (pred_valid[s]) begin
                nx[pred_lq_idx[s*LQ_IDX_W+:LQ_IDX_W]].pred_valid = 1'b1;
                nx[pred_lq_idx[s*LQ_IDX_W+:LQ_IDX_W]].pred_sq = pred_sq_ptr[s*SQ_PTR_W+:SQ_PTR_W];
            end
        end

        // ordering pointer
        for (int k = 0; k < 4; k++) begin
            int j;
            j = m_ord % LQ_DEPTH;
            if ((ptr_dist(m_tail, m_ord) > 0) && (executed(j) || exec_now[j])) begin
                m_ord = ptr_add(m_ord, 1);
            end else begin
                break;
            end
        end

        // commit and flush
        for (int k = 0; k < commit_v; k++) begin
            nx[at(k)].valid = 1'b0;
            nx[at(k)].exe   = EXE_PEND;
        end
        keep = count();
        if (flush_valid) begin
            keep = 0;
            for (int o = 0; o < count(); o++) begin
                int i;
                i = at(o);
                if (age(m[i].tag) < flush_age_v) begin
                    keep++;
                end else begin
                    nx[i].valid   = 1'b0;
                    nx[i].exe     = EXE_PEND;
                    nx[i].in_pipe = 1'b0;
                end
            end
            for (int p = 0; p < 2; p++) begin
                for (int s = 0; s < 3; s++) begin
                    if ((stage[p][s] >= 0) && (age(m[stage[p][s]].tag) >= flush_age_v)) begin
                        stage[p][s] = -1;
                    end
                end
            end
            new_tail = ptr_add(m_head, keep);
            if (ptr_dist(m_ord, m_head) > keep) m_ord = new_tail;
            if (ptr_dist(m_chk, m_head) > keep) m_chk = new_tail;
            next_tag = 8'(head_tag + flush_age_v);
        end

        // allocation
        prev_alloc_n = 0;
        for (int s = 0; s < 4; s++) begin
            if (alloc_valid[s]) begin
                int i;
                i                            = alloc_idx[s*LQ_IDX_W+:LQ_IDX_W];
                nx[i]                        = '{default: 0};
                nx[i].valid                  = 1'b1;
                nx[i].tag                    = alloc_tag[s*8+:8];
                nx[i].op                     = alloc_op[s*3+:3];
                nx[i].func                   = alloc_func[s*8+:8];
                nx[i].size                   = alloc_size[s*2+:2];
                nx[i].sgn                    = alloc_signed[s];
                nx[i].aq                     = alloc_aq[s];
                nx[i].rl                     = alloc_rl[s];
                nx[i].ssit                   = alloc_ssit[s*11+:11];
                nx[i].sq_pos                 = alloc_sq_pos[s*SQ_PTR_W+:SQ_PTR_W];
                nx[i].exe                    = EXE_PEND;
                prev_alloc_idx[prev_alloc_n] = i;
                prev_alloc_n++;
            end
        end

        // pipes advance: L3 wrote, L2 to L3, L1 to L2, issue or re-issue to L1
        for (int p = 0; p < 2; p++) begin
            stage[p][2] = stage[p][1];
            stage[p][1] = stage[p][0];
            stage[p][0] = -1;
            if (take[p]) begin
                stage[p][0] = took_idx[p];
            end else if (issue_v[p]) begin
                stage[p][0]              = issue_idx[p];
                nx[issue_idx[p]].issued  = 1'b1;
                nx[issue_idx[p]].in_pipe = 1'b1;
            end
        end

        // premature value read
        rd_pending = val_rd_en;
        if (val_rd_en) rd_expect = m[val_rd_idx].value;

        // pointers
        // queue control moves its tail back in the cycle after a flush
        m_head      = ptr_add(m_head, commit_v);
        m_tail_port = flush_valid ? m_tail : ptr_add(m_tail, prev_alloc_n);
        m_tail      = flush_valid ? new_tail : ptr_add(m_tail, prev_alloc_n);
        m_recover = flush_valid;

        // checked entries advance over done ones
        begin
            int adv;
            int most;
            adv  = 0;
            most = $urandom_range(0, 4);
            while ((adv < most) && (ptr_dist(
                m_tail, m_chk
            ) > adv) && (m[(m_chk+adv)%(2*LQ_DEPTH)%LQ_DEPTH].exe == EXE_DONE)) begin
                adv++;
            end
            m_chk = ptr_add(m_chk, adv);
        end

        m          = nx;
        flush_last = flush_valid;
    endtask

    // ========================================================================
    // Run
    // ========================================================================
    // model and pointers as they are after a reset
    task automatic model_reset();
        clear_inputs();
        m_head       = 0;
        m_tail       = 0;
        m_ord        = 0;
        m_tail_port  = 0;
        m_recover    = 0;
        m_chk        = 0;
        m_sq_head    = 0;
        m_sq_prev    = 0;
        next_tag     = 8'($urandom);
        flush_last   = 1'b0;
        prev_alloc_n = 0;
        rd_pending   = 1'b0;
        for (int p = 0; p < 2; p++) begin
            m_rei_valid[p] = 1'b0;
            m_rei_idx[p]   = 0;
            for (int s = 0; s < 3; s++) stage[p][s] = -1;
        end
        for (int i = 0; i < LQ_DEPTH; i++) m[i] = '{default: 0};
        head_ptr    = '0;
        tail_ptr    = '0;
        chk_ptr     = '0;
        sq_head_ptr = '0;
        head_tag    = next_tag;
    endtask

    initial begin
        int unsigned seed_state;
        finished   = 1'b0;
        errors     = 0;
        mid_rst    = 1'b0;
        seed_state = $urandom();
        seed_state = $urandom(seed_state + SEED);
        model_reset();

        @(negedge rst);
        for (cycle = 0; cycle < CYCLES; cycle++) begin
            @(posedge clk);
            #1;

            // reset in mid-traffic, then traffic from the first cycle after it
            if (cycle == CYCLES / 2) begin
                mid_rst = 1'b1;
                model_reset();
                repeat (3) @(posedge clk);
                #1;
                mid_rst = 1'b0;
            end

            drive();
            #1;
            check();
            step();
        end
        @(posedge clk);
        #1;
        clear_inputs();
        head_ptr    = ptr_enc(m_head);
        tail_ptr    = ptr_enc(m_tail_port);
        chk_ptr     = ptr_enc(m_chk);
        sq_head_ptr = sq_enc(m_sq_head);

        $display(
            "[lq%0d] flushes %0d re-issues %0d park+event %0d park+now %0d wake-later %0d retry-timer %0d",
            LQ_DEPTH, cov_flush, cov_rei, cov_park_same, cov_park_now, cov_wake_after,
            cov_retry_timer);
        $display(
            "[lq%0d] reordered %0d (ordering-pointer lag %0d) same-cycle pair in order %0d full %0d pred-bypass %0d bound %0d",
            LQ_DEPTH, cov_reord, cov_reord_lag, cov_pair_inorder, cov_full, cov_pred_bypass,
            cov_bound);
        $display("[lq%0d] re-issue offers replaced by an older entry %0d", LQ_DEPTH, cov_rei_older);
        if ((cov_flush == 0) || (cov_rei == 0) || (cov_park_same == 0) || (cov_wake_after == 0) ||
            (cov_retry_timer == 0) || (cov_pair_inorder == 0) || (cov_reord == 0) ||
            (cov_full == 0) || (cov_pred_bypass == 0) || (cov_bound == 0) ||
            (cov_rei_older == 0)) begin
            fail("a coverage goal was not reached");
        end
        finished = 1'b1;
    end

endmodule
