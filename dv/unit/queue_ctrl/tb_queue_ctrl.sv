// ============================================================================
// tb_queue_ctrl.sv : queue control against a reference model
// ============================================================================
`include "nb_lsu_defs.vh"

module tb_queue_ctrl;

    parameter LQ_DEPTH = 96;
    parameter SQ_DEPTH = 64;
    parameter CYCLES = 20000;

    localparam LQ_IDX_W = $clog2(LQ_DEPTH);
    localparam SQ_IDX_W = $clog2(SQ_DEPTH);
    localparam LQ_PTR_W = LQ_IDX_W + 1;
    localparam SQ_PTR_W = SQ_IDX_W + 1;
    localparam TAG_W = `NB_TAG_W;

    // ========================================================================
    // DUT
    // ========================================================================
    logic                     clk = 1'b0;
    logic                     rst = 1'b1;
    logic [              3:0] s_alloc_valid;
    logic [   4*`NB_OP_W-1:0] s_alloc_op;
    wire  [   4*LQ_IDX_W-1:0] s_alloc_lq_idx;
    wire  [   4*SQ_IDX_W-1:0] s_alloc_sq_idx;
    wire  [              2:0] s_alloc_lq_free;
    wire  [              2:0] s_alloc_sq_free;
    wire  [              3:0] lq_alloc_valid;
    wire  [   4*LQ_IDX_W-1:0] lq_alloc_idx;
    wire  [   4*SQ_PTR_W-1:0] lq_alloc_sq_pos;
    wire  [              3:0] sq_alloc_valid;
    wire  [   4*SQ_PTR_W-1:0] sq_alloc_ptr;
    logic [              3:0] s_commit_valid;
    logic [      4*TAG_W-1:0] s_commit_tag;
    logic [      4*TAG_W-1:0] lq_head_tags;
    logic [              3:0] lq_head_valid;
    logic [      4*TAG_W-1:0] sq_cmt_tags;
    logic [              3:0] sq_cmt_valid;
    wire  [              2:0] lq_commit_n;
    wire  [              2:0] sq_commit_n;
    logic                     flush_valid;
    logic [       LQ_IDX_W:0] lq_flush_keep;
    logic [       SQ_IDX_W:0] sq_flush_keep;
    logic                     sq_drain;
    wire  [     LQ_PTR_W-1:0] lq_head_ptr;
    wire  [     LQ_PTR_W-1:0] lq_tail_ptr;
    wire  [     SQ_PTR_W-1:0] sq_head_ptr;
    wire  [     SQ_PTR_W-1:0] sq_cmt_ptr;
    wire  [     SQ_PTR_W-1:0] sq_tail_ptr;
    logic [              2:0] lq_ready_n;
    logic [              2:0] sq_ready_n;
    wire  [              2:0] m_cready_lq;
    wire  [              2:0] m_cready_sq;
    logic [        TAG_W-1:0] head_tag;
    logic [        TAG_W-1:0] flush_tag;
    logic [              2:0] fault_valid;
    logic [      3*TAG_W-1:0] fault_tag;
    logic [3*`NB_CAUSE_W-1:0] fault_cause;
    logic [   3*`NB_VA_W-1:0] fault_vaddr;
    wire                      m_fault_valid;
    wire  [        TAG_W-1:0] m_fault_tag;
    wire  [  `NB_CAUSE_W-1:0] m_fault_cause;
    wire  [     `NB_VA_W-1:0] m_fault_vaddr;
    logic                     mode_hold;
    wire                      lq_empty;
    wire                      sq_empty;
    wire                      cnt_lq_full;
    wire                      cnt_sq_full;

    nb_lsu_queue_ctrl #(
        .LQ_DEPTH(LQ_DEPTH),
        .SQ_DEPTH(SQ_DEPTH)
    ) dut (
        .clk            (clk),
        .rst            (rst),
        .s_alloc_valid  (s_alloc_valid),
        .s_alloc_op     (s_alloc_op),
        .s_alloc_lq_idx (s_alloc_lq_idx),
        .s_alloc_sq_idx (s_alloc_sq_idx),
        .s_alloc_lq_free(s_alloc_lq_free),
        .s_alloc_sq_free(s_alloc_sq_free),
        .lq_alloc_valid (lq_alloc_valid),
        .lq_alloc_idx   (lq_alloc_idx),
        .lq_alloc_sq_pos(lq_alloc_sq_pos),
        .sq_alloc_valid (sq_alloc_valid),
        .sq_alloc_ptr   (sq_alloc_ptr),
        .s_commit_valid (s_commit_valid),
        .s_commit_tag   (s_commit_tag),
        .lq_head_tags   (lq_head_tags),
        .lq_head_valid  (lq_head_valid),
        .sq_cmt_tags    (sq_cmt_tags),
        .sq_cmt_valid   (sq_cmt_valid),
        .lq_commit_n    (lq_commit_n),
        .sq_commit_n    (sq_commit_n),
        .flush_valid    (flush_valid),
        .lq_flush_keep  (lq_flush_keep),
        .sq_flush_keep  (sq_flush_keep),
        .sq_drain       (sq_drain),
        .lq_head_ptr    (lq_head_ptr),
        .lq_tail_ptr    (lq_tail_ptr),
        .sq_head_ptr    (sq_head_ptr),
        .sq_cmt_ptr     (sq_cmt_ptr),
        .sq_tail_ptr    (sq_tail_ptr),
        .lq_ready_n     (lq_ready_n),
        .sq_ready_n     (sq_ready_n),
        .m_cready_lq    (m_cready_lq),
        .m_cready_sq    (m_cready_sq),
        .head_tag       (head_tag),
        .flush_tag      (flush_tag),
        .fault_valid    (fault_valid),
        .fault_tag      (fault_tag),
        .fault_cause    (fault_cause),
        .fault_vaddr    (fault_vaddr),
        .m_fault_valid  (m_fault_valid),
        .m_fault_tag    (m_fault_tag),
        .m_fault_cause  (m_fault_cause),
        .m_fault_vaddr  (m_fault_vaddr),
        .mode_hold      (mode_hold),
        .lq_empty       (lq_empty),
        .sq_empty       (sq_empty),
        .cnt_lq_full    (cnt_lq_full),
        .cnt_sq_full    (cnt_sq_full)
    );

    always #5 clk = ~clk;

    // ========================================================================
    // Reference model
    // ========================================================================
    typedef struct {
        logic [TAG_W-1:0]    tag;
        logic [`NB_OP_W-1:0] op;
        bit                  in_lq;
        bit                  in_sq;
    } op_t;

    typedef struct {
        logic [TAG_W-1:0] tag;
        bit               ready;
    } entry_t;

    op_t                      rob               [$];
    entry_t                   lq                [$];
    entry_t                   sq                [$];
    entry_t                   lq_removed        [$];
    int                       sq_committed;
    longint                   lq_head_abs;
    longint                   sq_head_abs;
    longint                   lq_tail_abs;
    longint                   sq_tail_abs;
    bit                       exp_recover;
    logic   [      TAG_W-1:0] next_tag;
    int                       last_group;

    // expected registered outputs
    int                       exp_lq_free;
    int                       exp_sq_free;
    bit                       exp_forced;
    int                       exp_cready_lq;
    int                       exp_cready_sq;
    bit                       exp_fault_valid;
    logic   [      TAG_W-1:0] exp_fault_tag;
    logic   [`NB_CAUSE_W-1:0] exp_fault_cause;
    logic   [   `NB_VA_W-1:0] exp_fault_vaddr;

    int                       errors;
    int                       flushes;
    int                       mid_group_flushes;
    int                       commits;
    int                       full_cycles;
    int                       fault_takes;
    int                       stale_counts;

    function automatic bit takes_lq(input logic [`NB_OP_W-1:0] op);
        return op != `NB_OP_STORE;
    endfunction

    function automatic bit takes_sq(input logic [`NB_OP_W-1:0] op);
        return (op == `NB_OP_STORE) || (op == `NB_OP_SC) || (op == `NB_OP_AMO) ||
               (op == `NB_OP_FENCE_TSO);
    endfunction

    function automatic logic [LQ_PTR_W-1:0] lq_ptr_of(input longint abs_pos);
        return {1'(((abs_pos / LQ_DEPTH) % 2)), LQ_IDX_W'(abs_pos % LQ_DEPTH)};
    endfunction

    function automatic logic [SQ_PTR_W-1:0] sq_ptr_of(input longint abs_pos);
        return {1'(((abs_pos / SQ_DEPTH) % 2)), SQ_IDX_W'(abs_pos % SQ_DEPTH)};
    endfunction

    function automatic int min4(input int value);
        return (value > 4) ? 4 : value;
    endfunction

    function automatic logic [TAG_W-1:0] age_of(input logic [TAG_W-1:0] tag,
                                                input logic [TAG_W-1:0] head);
        return tag - head;
    endfunction

    task automatic fail(input string what);
        errors++;
        if (errors <= 20) $display("%0t ERROR %s", $time, what);
    endtask

    task automatic model_reset();
        rob.delete();
        lq.delete();
        sq.delete();
        lq_removed.delete();
        sq_committed    = 0;
        lq_head_abs     = 0;
        sq_head_abs     = 0;
        lq_tail_abs     = 0;
        sq_tail_abs     = 0;
        exp_recover     = 0;
        next_tag        = TAG_W'($urandom);
        last_group      = 0;
        exp_lq_free     = 0;
        exp_sq_free     = 0;
        exp_forced      = 1;
        exp_cready_lq   = 0;
        exp_cready_sq   = 0;
        exp_fault_valid = 0;
    endtask

    // ========================================================================
    // Stimulus and checks
    // ========================================================================
    int lq_free_now;
    int sq_free_now;
    int hold_left;
    int stall_left;
    int reset_left;

    task automatic check_registered();
        int exp_free_lq_out;
        int exp_free_sq_out;
        exp_free_lq_out = (mode_hold || rst) ? 0 : exp_lq_free;
        exp_free_sq_out = (mode_hold || rst) ? 0 : exp_sq_free;
        if (s_alloc_lq_free !== 3'(exp_free_lq_out))
            fail($sformatf("lq free %0d exp %0d", s_alloc_lq_free, exp_free_lq_out));
        if (s_alloc_sq_free !== 3'(exp_free_sq_out))
            fail($sformatf("sq free %0d exp %0d", s_alloc_sq_free, exp_free_sq_out));
        if (m_cready_lq !== 3'(rst ? 0 : exp_cready_lq))
            fail($sformatf("cready lq %0d exp %0d", m_cready_lq, exp_cready_lq));
        if (m_cready_sq !== 3'(rst ? 0 : exp_cready_sq))
            fail($sformatf("cready sq %0d exp %0d", m_cready_sq, exp_cready_sq));
        if (!rst) begin
            if (lq_head_ptr !== lq_ptr_of(lq_head_abs))
                fail($sformatf("lq head %h exp %h", lq_head_ptr, lq_ptr_of(lq_head_abs)));
            if (lq_tail_ptr !== lq_ptr_of(lq_tail_abs))
                fail($sformatf("lq tail %h exp %h", lq_tail_ptr, lq_ptr_of(lq_tail_abs)));
            if (sq_head_ptr !== sq_ptr_of(sq_head_abs)) fail("sq head");
            if (sq_cmt_ptr !== sq_ptr_of(sq_head_abs + sq_committed)) fail("sq cmt");
            if (sq_tail_ptr !== sq_ptr_of(sq_tail_abs))
                fail($sformatf("sq tail %h exp %h", sq_tail_ptr, sq_ptr_of(sq_tail_abs)));
            if (lq_empty !== (lq_tail_abs == lq_head_abs)) fail("lq empty");
            if (sq_empty !== (sq_tail_abs == sq_head_abs)) fail("sq empty");
            if (m_fault_valid !== exp_fault_valid) fail("fault valid");
            if (exp_fault_valid && ((m_fault_tag !== exp_fault_tag) ||
                                    (m_fault_cause !== exp_fault_cause) ||
                                    (m_fault_vaddr !== exp_fault_vaddr)))
                fail($sformatf("fault tag %h exp %h", m_fault_tag, exp_fault_tag));
        end
    endtask

    task automatic cycle_step(input int cycle);
        op_t                    group       [$];
        int                     n_commit;
        int                     n_commit_lq;
        int                     n_commit_sq;
        int                     lq_seen;
        int                     sq_seen;
        bit                     do_flush;
        logic [      TAG_W-1:0] ftag;
        logic [      TAG_W-1:0] fage;
        int                     lq_keep;
        int                     sq_keep;
        int                     lq_alloc;
        int                     sq_alloc;
        int                     want;
        int                     ready_run;
        int                     lq_ready_kept;
        bit                     cand_valid  [4];
        logic [      TAG_W-1:0] cand_tag    [4];
        logic [`NB_CAUSE_W-1:0] cand_cause  [4];
        logic [   `NB_VA_W-1:0] cand_vaddr  [4];
        int                     best;
        logic [      TAG_W-1:0] htag;
        bit                     in_reset;
        bit                     exp_full_lq;
        bit                     exp_full_sq;

        // reset and mode hold schedule, driven clear of the clock edge
        #1;
        if (reset_left == 0 && cycle > 50 && ($urandom % 1500) == 0) reset_left = 1 + $urandom % 3;
        in_reset = (reset_left > 0) || (cycle < 3);
        if (reset_left > 0) reset_left--;
        if (hold_left == 0 && ($urandom % 300) == 0) hold_left = 1 + $urandom % 40;
        mode_hold = (hold_left > 0);
        if (hold_left > 0) hold_left--;
        rst = in_reset;

        // registered outputs of this cycle
        #1;
        check_registered();

        htag           = (rob.size() != 0) ? rob[0].tag : next_tag;
        head_tag       = htag;

        // commit within the ready counts
        n_commit       = 0;
        n_commit_lq    = 0;
        n_commit_sq    = 0;
        s_commit_valid = 4'b0000;
        s_commit_tag   = $urandom;
        want           = $urandom % 5;
        if ($urandom % 4 == 0) want = 4;
        if (stall_left > 0) begin
            want = 0;
            stall_left--;
        end else if (($urandom % 400) == 0) begin
            stall_left = 60 + $urandom % 100;
        end
        while (!in_reset && n_commit < want && n_commit < rob.size()) begin
            op_t op = rob[n_commit];
            if (op.in_lq && n_commit_lq >= m_cready_lq) break;
            if (op.in_sq && n_commit_sq >= m_cready_sq) break;
            s_commit_valid[n_commit]            = 1'b1;
            s_commit_tag[n_commit*TAG_W+:TAG_W] = op.tag;
            n_commit_lq += op.in_lq;
            n_commit_sq += op.in_sq;
            n_commit++;
        end
        if (in_reset) begin
            s_commit_valid = 4'($urandom);
        end

        // head tags as the queues present them
        lq_head_valid = 4'b0000;
        sq_cmt_valid  = 4'b0000;
        lq_head_tags  = {$urandom, $urandom};
        sq_cmt_tags   = {$urandom, $urandom};
        for (int i = 0; i < 4; i++) begin
            if (i < lq.size()) begin
                lq_head_valid[i]             = 1'b1;
                lq_head_tags[i*TAG_W+:TAG_W] = lq[i].tag;
            end
            if (sq_committed + i < sq.size()) begin
                sq_cmt_valid[i]             = 1'b1;
                sq_cmt_tags[i*TAG_W+:TAG_W] = sq[sq_committed+i].tag;
            end
        end

        // flush at a tag younger than every committing op
        do_flush = 0;
        ftag     = '0;
        if (!in_reset && rob.size() > n_commit && ($urandom % 10) == 0) begin
            int lo = (n_commit == 0) ? 1 : n_commit;
            int pick;
            if (rob.size() > lo) begin
                if (($urandom % 2) && last_group > 0 && rob.size() - last_group >= lo) begin
                    pick = rob.size() - last_group + $urandom % last_group;
                    mid_group_flushes++;
                end else begin
                    pick = lo + $urandom % (rob.size() - lo);
                end
                do_flush = 1;
                ftag     = rob[pick].tag;
                // sometimes a tag between two memory ops
                if (pick > lo && ($urandom % 3) == 0 && rob[pick].tag != rob[pick-1].tag + 1)
                    ftag = rob[pick-1].tag + 1;
            end
        end
        // the queues count their kept entries in the cycle after a flush
        fage    = age_of(ftag, htag);
        lq_keep = lq.size();
        sq_keep = sq.size();
        flush_valid   = do_flush;
        flush_tag     = do_flush ? ftag : TAG_W'($urandom);
        lq_flush_keep = exp_recover ? (LQ_IDX_W + 1)'(lq_keep) : (LQ_IDX_W + 1)'($urandom);
        sq_flush_keep = exp_recover ? (SQ_IDX_W + 1)'(sq_keep) : (SQ_IDX_W + 1)'($urandom);
        if (do_flush) flushes++;

        // drain of a committed store
        sq_drain      = !in_reset && (sq_committed > 0) && ($urandom % 3 != 0);

        // allocation up to the free counts, nearly every cycle
        lq_free_now   = s_alloc_lq_free;
        sq_free_now   = s_alloc_sq_free;
        lq_alloc      = 0;
        sq_alloc      = 0;
        s_alloc_valid = 4'b0000;
        s_alloc_op    = 12'($urandom);
        group.delete();
        want = ($urandom % 4 == 0) ? $urandom % 5 : 4;
        for (int slot = 0; slot < want; slot++) begin
            op_t op;
            int  kind = $urandom % 16;
            op.op = (kind < 6) ? `NB_OP_LOAD : (kind < 11) ? `NB_OP_STORE :
                    `NB_OP_W'(2 + $urandom % 5);
            op.in_lq = takes_lq(op.op);
            op.in_sq = takes_sq(op.op);
            if (lq_alloc + op.in_lq > lq_free_now) break;
            if (sq_alloc + op.in_sq > sq_free_now) break;
            if (8'(next_tag + 8'd2 - htag) > 8'd240) break;
            op.tag                              = next_tag;
            next_tag                            = next_tag + (($urandom % 4 == 0) ? 2 : 1);
            s_alloc_valid[slot]                 = 1'b1;
            s_alloc_op[slot*`NB_OP_W+:`NB_OP_W] = op.op;
            lq_alloc += op.in_lq;
            sq_alloc += op.in_sq;
            group.push_back(op);
        end
        // the ROB keeps offering ops during a flush, and they must be ignored
        if (do_flush || in_reset) begin
            if (group.size() > 0) next_tag = group[0].tag;
            group.delete();
            lq_alloc = 0;
            sq_alloc = 0;
        end

        // faults from the three ports
        fault_valid = 3'b000;
        fault_tag   = {$urandom, $urandom};
        fault_cause = 12'($urandom);
        fault_vaddr = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        for (int port = 0; port < 3; port++) begin
            if (!in_reset && rob.size() > n_commit && ($urandom % 8) == 0) begin
                int pick = n_commit + $urandom % (rob.size() - n_commit);
                fault_valid[port]            = 1'b1;
                fault_tag[port*TAG_W+:TAG_W] = rob[pick].tag;
            end
        end

        // ready flags, set from the oldest entries
        foreach (lq[i]) if (!lq[i].ready && ($urandom % 3 == 0)) lq[i].ready = 1;
        foreach (sq[i]) if (!sq[i].ready && ($urandom % 3 == 0)) sq[i].ready = 1;

        // combinational outputs
        #1;
        if (!in_reset) begin
            lq_seen = 0;
            sq_seen = 0;
            for (int slot = 0; slot < 4; slot++) begin
                if (s_alloc_valid[slot] && !do_flush) begin
                    longint lq_pos = lq_head_abs + lq.size() + lq_seen;
                    longint sq_pos = sq_head_abs + sq.size() + sq_seen;
                    op_t    op = group[slot];
                    if (lq_alloc_valid[slot] !== op.in_lq) fail("lq alloc valid");
                    if (sq_alloc_valid[slot] !== op.in_sq) fail("sq alloc valid");
                    if (op.in_lq && s_alloc_lq_idx[slot*LQ_IDX_W+:LQ_IDX_W] !==
                        LQ_IDX_W'(lq_pos % LQ_DEPTH))
                        fail("lq idx");
                    if (op.in_lq && lq_alloc_idx[slot*LQ_IDX_W+:LQ_IDX_W] !==
                        LQ_IDX_W'(lq_pos % LQ_DEPTH))
                        fail("lq alloc idx");
                    if (op.in_lq && lq_alloc_sq_pos[slot*SQ_PTR_W+:SQ_PTR_W] !== sq_ptr_of(sq_pos))
                        fail("lq sq pos");
                    if (op.in_sq && s_alloc_sq_idx[slot*SQ_IDX_W+:SQ_IDX_W] !==
                        SQ_IDX_W'(sq_pos % SQ_DEPTH))
                        fail("sq idx");
                    if (op.in_sq && sq_alloc_ptr[slot*SQ_PTR_W+:SQ_PTR_W] !== sq_ptr_of(sq_pos))
                        fail("sq alloc ptr");
                    lq_seen += op.in_lq;
                    sq_seen += op.in_sq;
                end else if (lq_alloc_valid[slot] || sq_alloc_valid[slot]) begin
                    fail("allocation taken in a flush cycle");
                end
            end
            if (lq_commit_n !== 3'(n_commit_lq))
                fail($sformatf("lq commit %0d exp %0d", lq_commit_n, n_commit_lq));
            if (sq_commit_n !== 3'(n_commit_sq))
                fail($sformatf("sq commit %0d exp %0d", sq_commit_n, n_commit_sq));
        end else begin
            if (lq_alloc_valid !== 4'b0000 || sq_alloc_valid !== 4'b0000)
                fail("allocation in reset");
            if (lq_commit_n !== 3'd0 || sq_commit_n !== 3'd0) fail("commit in reset");
        end
        exp_full_lq = !in_reset && !mode_hold && !do_flush && !exp_forced && exp_lq_free == 0;
        exp_full_sq = !in_reset && !mode_hold && !do_flush && !exp_forced && exp_sq_free == 0;
        if (cnt_lq_full !== exp_full_lq) fail("lq full count");
        if (cnt_sq_full !== exp_full_sq) fail("sq full count");
        full_cycles += exp_full_lq + exp_full_sq;

        // oldest fault candidates, held first then ports in order
        cand_valid[0] = exp_fault_valid;
        cand_tag[0]   = exp_fault_tag;
        cand_cause[0] = exp_fault_cause;
        cand_vaddr[0] = exp_fault_vaddr;
        for (int i = 0; i < n_commit; i++) begin
            if (exp_fault_valid && rob[i].tag == exp_fault_tag) begin
                cand_valid[0] = 0;
                fault_takes++;
            end
        end
        for (int port = 0; port < 3; port++) begin
            cand_valid[port+1] = fault_valid[port];
            cand_tag[port+1]   = fault_tag[port*TAG_W+:TAG_W];
            cand_cause[port+1] = fault_cause[port*`NB_CAUSE_W+:`NB_CAUSE_W];
            cand_vaddr[port+1] = fault_vaddr[port*`NB_VA_W+:`NB_VA_W];
        end
        best = -1;
        for (int i = 0; i < 4; i++) begin
            if (cand_valid[i] && do_flush && age_of(cand_tag[i], htag) >= fage) cand_valid[i] = 0;
            if (cand_valid[i] && (best < 0 || age_of(
                    cand_tag[i], htag
                ) < age_of(
                    cand_tag[best], htag
                )))
                best = i;
        end

        // ready counts for the next cycle, after this cycle's commits
        ready_run = 0;
        for (int i = n_commit_lq; i < lq.size() && ready_run < 4 && lq[i].ready; i++) ready_run++;
        lq_ready_kept = ready_run;

        // In the cycle after a flush the replay unit's count can still run on
        // over removed loads that had passed, and only the kept ones may show
        if (exp_recover && ready_run == lq.size()) begin
            for (int i = 0; i < lq_removed.size() && ready_run < 4 && lq_removed[i].ready; i++)
                ready_run++;
            if (ready_run > lq_ready_kept) stale_counts++;
        end
        lq_ready_n = 3'(ready_run);
        ready_run  = 0;
        for (int i = sq_committed + n_commit_sq; i < sq.size() && ready_run < 4 && sq[i].ready; i++)
            ready_run++;
        sq_ready_n = 3'(ready_run);

        // model update at the clock edge
        @(posedge clk);
        if (in_reset) begin
            model_reset();
            return;
        end
        // tails move back in the cycle after a flush and hold in a flush cycle
        if (exp_recover) begin
            lq_tail_abs = lq_head_abs + lq_keep;
            sq_tail_abs = sq_head_abs + sq_keep;
        end
        commits += n_commit;
        repeat (n_commit) void'(rob.pop_front());
        repeat (n_commit_lq) void'(lq.pop_front());
        lq_head_abs += n_commit_lq;
        sq_committed += n_commit_sq;
        if (sq_drain) begin
            void'(sq.pop_front());
            sq_committed--;
            sq_head_abs++;
        end
        if (do_flush) begin
            while (rob.size() > 0 && age_of(
                rob[rob.size()-1].tag, htag
            ) >= fage)
            void'(rob.pop_back());
            lq_removed.delete();
            while (lq.size() > 0 && age_of(lq[lq.size()-1].tag, htag) >= fage)
                lq_removed.push_front(lq.pop_back());
            while (sq.size() > sq_committed && age_of(
                sq[sq.size()-1].tag, htag
            ) >= fage)
            void'(sq.pop_back());
            next_tag = ftag;
        end
        foreach (group[i]) begin
            entry_t entry;
            entry.tag   = group[i].tag;
            entry.ready = 0;
            rob.push_back(group[i]);
            if (group[i].in_lq) lq.push_back(entry);
            if (group[i].in_sq) sq.push_back(entry);
        end
        last_group      = group.size();

        if (!exp_recover && !do_flush) begin
            lq_tail_abs = lq_head_abs + lq.size();
            sq_tail_abs = sq_head_abs + sq.size();
        end
        exp_recover     = do_flush;
        exp_forced      = do_flush;
        exp_lq_free     = do_flush ? 0 : min4(LQ_DEPTH - lq.size());
        exp_sq_free     = do_flush ? 0 : min4(SQ_DEPTH - sq.size());
        exp_cready_lq   = do_flush ? 0 : lq_ready_kept;
        exp_cready_sq   = do_flush ? 0 : sq_ready_n;
        exp_fault_valid = (best >= 0);
        if (best >= 0) begin
            exp_fault_tag   = cand_tag[best];
            exp_fault_cause = cand_cause[best];
            exp_fault_vaddr = cand_vaddr[best];
        end
    endtask

    initial begin
        errors            = 0;
        flushes           = 0;
        mid_group_flushes = 0;
        commits           = 0;
        full_cycles       = 0;
        fault_takes       = 0;
        stale_counts      = 0;
        hold_left         = 0;
        stall_left        = 0;
        reset_left        = 0;
        s_alloc_valid     = '0;
        s_commit_valid    = '0;
        flush_valid       = 1'b0;
        sq_drain          = 1'b0;
        fault_valid       = '0;
        mode_hold         = 1'b0;
        model_reset();
        @(posedge clk);
        for (int cycle = 0; cycle < CYCLES; cycle++) begin
            cycle_step(cycle);
        end
        $display("cycles %0d commits %0d flushes %0d mid-group %0d full %0d fault commits %0d",
                 CYCLES, commits, flushes, mid_group_flushes, full_cycles, fault_takes);
        $display("stale ready counts after a flush %0d", stale_counts);
        if (errors != 0) $fatal(1, "FAIL tb_queue_ctrl with %0d errors", errors);
        if (flushes < CYCLES / 40 || commits < CYCLES / 4 || full_cycles == 0 || stale_counts == 0)
            $fatal(1, "FAIL tb_queue_ctrl stimulus too thin");
        $display("PASS tb_queue_ctrl");
        $finish;
    end

endmodule
