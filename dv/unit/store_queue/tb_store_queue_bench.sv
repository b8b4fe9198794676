// ============================================================================
// tb_store_queue_bench.sv : store queue bench with search reference model
// ============================================================================
`include "nb_lsu_defs.vh"

module tb_store_queue_bench #(
    parameter int DEPTH = 64
) (
    output bit done
);

    // ========================================================================
    // Parameters
    // ========================================================================
    localparam int IDX_W = $clog2(DEPTH);
    localparam int PTR_W = IDX_W + 1;
    localparam int NUM_PAGES = 6;
    localparam int RAND_CYCLES = 12000;
    localparam int DRAIN_LIMIT = 4000;
    localparam int WATCHDOG = 80000;

    // page roles
    localparam int PG_A = 0;
    localparam int PG_B = 1;
    localparam int PG_ALIAS = 2;
    localparam int PG_IO = 3;
    localparam int PG_PFAULT = 4;
    localparam int PG_AFAULT = 5;

    // ========================================================================
    // Clock, reset and DUT
    // ========================================================================
    logic clk = 1'b0;
    logic rst = 1'b1;

    always #5 clk = ~clk;

    logic                        s_sta_valid;
    logic                        s_sta_ready;
    logic [       `NB_TAG_W-1:0] s_sta_tag;
    logic [           IDX_W-1:0] s_sta_sq_idx;
    logic [        `NB_XLEN-1:0] s_sta_base;
    logic [        `NB_XLEN-1:0] s_sta_offset;
    logic                        s_std_valid;
    logic                        s_std_ready;
    logic [           IDX_W-1:0] s_std_sq_idx;
    logic [        `NB_XLEN-1:0] s_std_data;
    logic                        m_tlb_req_valid;
    logic [        `NB_VA_W-1:0] m_tlb_req_vaddr;
    logic                        m_tlb_req_store;
    logic                        m_tlb_resp_hit;
    logic [        `NB_PA_W-1:0] m_tlb_resp_paddr;
    logic [ `NB_TLB_FAULT_W-1:0] m_tlb_resp_fault;
    logic                        m_tlb_resp_io;
    logic                        walk_done;
    logic [                 3:0] alloc_valid;
    logic [         4*PTR_W-1:0] alloc_ptr;
    logic [     4*`NB_TAG_W-1:0] alloc_tag;
    logic [      4*`NB_OP_W-1:0] alloc_op;
    logic [    4*`NB_SIZE_W-1:0] alloc_size;
    logic [4*`NB_SSIT_IDX_W-1:0] alloc_ssit;
    logic [           PTR_W-1:0] head_ptr;
    logic [           PTR_W-1:0] cmt_ptr;
    logic [           PTR_W-1:0] tail_ptr;
    logic [                 2:0] commit_n;
    logic [       `NB_TAG_W-1:0] head_tag;
    logic                        flush_valid;
    logic [       `NB_TAG_W-1:0] flush_tag;
    logic [             IDX_W:0] flush_keep;
    logic [     4*`NB_TAG_W-1:0] cmt_tags;
    logic [                 3:0] cmt_valid;
    logic [                 2:0] ready_n;
    logic [                 1:0] srch_valid;
    logic [    2*`NB_LINE_W-1:0] srch_line;
    logic [2*`NB_LINE_BYTES-1:0] srch_mask;
    logic [2*`NB_LINE_OFF_W-1:0] srch_off;
    logic [         2*PTR_W-1:0] srch_sq_pos;
    logic [                 1:0] srch_fwd;
    logic [      2*`NB_XLEN-1:0] srch_data;
    logic [                 1:0] srch_wait;
    logic [         2*PTR_W-1:0] srch_wait_ptr;
    logic [                 1:0] srch_wait_data;
    logic [                 1:0] srch_unres;
    logic [2*`NB_SSIT_IDX_W-1:0] srch_unres_ssit;
    logic [         2*PTR_W-1:0] srch_bound;
    logic [         2*PTR_W-1:0] pred_ptr;
    logic [                 1:0] pred_pending;
    logic                        res_valid;
    logic [           PTR_W-1:0] res_ptr;
    logic                        data_valid;
    logic [           IDX_W-1:0] data_idx;
    logic                        fault_valid;
    logic [       `NB_TAG_W-1:0] fault_tag;
    logic [     `NB_CAUSE_W-1:0] fault_cause;
    logic [        `NB_VA_W-1:0] fault_vaddr;
    logic                        drn_valid;
    logic                        drn_ready;
    logic [      `NB_LINE_W-1:0] drn_line;
    logic [  `NB_LINE_OFF_W-1:0] drn_off;
    logic [  `NB_LINE_BYTES-1:0] drn_mask;
    logic [        `NB_XLEN-1:0] drn_data;
    logic [       `NB_DRN_W-1:0] drn_kind;
    logic                        drn_writes;
    logic                        drain;
    logic                        cm_valid;
    logic [        `NB_OP_W-1:0] cm_op;
    logic [        `NB_PA_W-1:0] cm_pa;
    logic [      `NB_SIZE_W-1:0] cm_size;
    logic [        `NB_XLEN-1:0] cm_data;
    logic                        cm_resolved;
    logic                        cm_data_ok;
    logic                        cm_fault;
    logic                        cm_io;

    // outputs as settled in each cycle, sampled away from the clock edge
    logic                        s_sta_ready_w;
    logic                        s_std_ready_w;
    logic                        m_tlb_req_valid_w;
    logic [        `NB_VA_W-1:0] m_tlb_req_vaddr_w;
    logic                        m_tlb_req_store_w;
    logic [             IDX_W:0] flush_keep_w;
    logic [     4*`NB_TAG_W-1:0] cmt_tags_w;
    logic [                 3:0] cmt_valid_w;
    logic [                 2:0] ready_n_w;
    logic [                 1:0] srch_fwd_w;
    logic [      2*`NB_XLEN-1:0] srch_data_w;
    logic [                 1:0] srch_wait_w;
    logic [         2*PTR_W-1:0] srch_wait_ptr_w;
    logic [                 1:0] srch_wait_data_w;
    logic [                 1:0] srch_unres_w;
    logic [2*`NB_SSIT_IDX_W-1:0] srch_unres_ssit_w;
    logic [         2*PTR_W-1:0] srch_bound_w;
    logic [                 1:0] pred_pending_w;
    logic                        res_valid_w;
    logic [           PTR_W-1:0] res_ptr_w;
    logic                        data_valid_w;
    logic [           IDX_W-1:0] data_idx_w;
    logic                        fault_valid_w;
    logic [       `NB_TAG_W-1:0] fault_tag_w;
    logic [     `NB_CAUSE_W-1:0] fault_cause_w;
    logic [        `NB_VA_W-1:0] fault_vaddr_w;
    logic                        drn_valid_w;
    logic [      `NB_LINE_W-1:0] drn_line_w;
    logic [  `NB_LINE_OFF_W-1:0] drn_off_w;
    logic [  `NB_LINE_BYTES-1:0] drn_mask_w;
    logic [        `NB_XLEN-1:0] drn_data_w;
    logic [       `NB_DRN_W-1:0] drn_kind_w;
    logic                        drn_writes_w;
    logic                        drain_w;
    logic                        cm_valid_w;
    logic [        `NB_OP_W-1:0] cm_op_w;
    logic [        `NB_PA_W-1:0] cm_pa_w;
    logic [      `NB_SIZE_W-1:0] cm_size_w;
    logic [        `NB_XLEN-1:0] cm_data_w;
    logic                        cm_resolved_w;
    logic                        cm_data_ok_w;
    logic                        cm_fault_w;
    logic                        cm_io_w;

    always @(negedge clk) begin
        s_sta_ready     = s_sta_ready_w;
        s_std_ready     = s_std_ready_w;
        m_tlb_req_valid = m_tlb_req_valid_w;
        m_tlb_req_vaddr = m_tlb_req_vaddr_w;
        m_tlb_req_store = m_tlb_req_store_w;
        flush_keep      = flush_keep_w;
        cmt_tags        = cmt_tags_w;
        cmt_valid       = cmt_valid_w;
        ready_n         = ready_n_w;
        srch_fwd        = srch_fwd_w;
        srch_data       = srch_data_w;
        srch_wait       = srch_wait_w;
        srch_wait_ptr   = srch_wait_ptr_w;
        srch_wait_data  = srch_wait_data_w;
        srch_unres      = srch_unres_w;
        srch_unres_ssit = srch_unres_ssit_w;
        srch_bound      = srch_bound_w;
        pred_pending    = pred_pending_w;
        res_valid       = res_valid_w;
        res_ptr         = res_ptr_w;
        data_valid      = data_valid_w;
        data_idx        = data_idx_w;
        fault_valid     = fault_valid_w;
        fault_tag       = fault_tag_w;
        fault_cause     = fault_cause_w;
        fault_vaddr     = fault_vaddr_w;
        drn_valid       = drn_valid_w;
        drn_line        = drn_line_w;
        drn_off         = drn_off_w;
        drn_mask        = drn_mask_w;
        drn_data        = drn_data_w;
        drn_kind        = drn_kind_w;
        drn_writes      = drn_writes_w;
        drain           = drain_w;
        cm_valid        = cm_valid_w;
        cm_op           = cm_op_w;
        cm_pa           = cm_pa_w;
        cm_size         = cm_size_w;
        cm_data         = cm_data_w;
        cm_resolved     = cm_resolved_w;
        cm_data_ok      = cm_data_ok_w;
        cm_fault        = cm_fault_w;
        cm_io           = cm_io_w;
    end

    nb_lsu_store_queue #(
        .SQ_DEPTH(DEPTH)
    ) dut (
        .clk             (clk),
        .rst             (rst),
        .s_sta_valid     (s_sta_valid),
        .s_sta_ready     (s_sta_ready_w),
        .s_sta_tag       (s_sta_tag),
        .s_sta_sq_idx    (s_sta_sq_idx),
        .s_sta_base      (s_sta_base),
        .s_sta_offset    (s_sta_offset),
        .s_std_valid     (s_std_valid),
        .s_std_ready     (s_std_ready_w),
        .s_std_sq_idx    (s_std_sq_idx),
        .s_std_data      (s_std_data),
        .m_tlb_req_valid (m_tlb_req_valid_w),
        .m_tlb_req_vaddr (m_tlb_req_vaddr_w),
        .m_tlb_req_store (m_tlb_req_store_w),
        .m_tlb_resp_hit  (m_tlb_resp_hit),
        .m_tlb_resp_paddr(m_tlb_resp_paddr),
        .m_tlb_resp_fault(m_tlb_resp_fault),
        .m_tlb_resp_io   (m_tlb_resp_io),
        .walk_done       (walk_done),
        .alloc_valid     (alloc_valid),
        .alloc_ptr       (alloc_ptr),
        .alloc_tag       (alloc_tag),
        .alloc_op        (alloc_op),
        .alloc_size      (alloc_size),
        .alloc_ssit      (alloc_ssit),
        .head_ptr        (head_ptr),
        .cmt_ptr         (cmt_ptr),
        .tail_ptr        (tail_ptr),
        .commit_n        (commit_n),
        .head_tag        (head_tag),
        .flush_valid     (flush_valid),
        .flush_tag       (flush_tag),
        .flush_keep      (flush_keep_w),
        .cmt_tags        (cmt_tags_w),
        .cmt_valid       (cmt_valid_w),
        .ready_n         (ready_n_w),
        .srch_valid      (srch_valid),
        .srch_line       (srch_line),
        .srch_mask       (srch_mask),
        .srch_off        (srch_off),
        .srch_sq_pos     (srch_sq_pos),
        .srch_fwd        (srch_fwd_w),
        .srch_data       (srch_data_w),
        .srch_wait       (srch_wait_w),
        .srch_wait_ptr   (srch_wait_ptr_w),
        .srch_wait_data  (srch_wait_data_w),
        .srch_unres      (srch_unres_w),
        .srch_unres_ssit (srch_unres_ssit_w),
        .srch_bound      (srch_bound_w),
        .pred_ptr        (pred_ptr),
        .pred_pending    (pred_pending_w),
        .res_valid       (res_valid_w),
        .res_ptr         (res_ptr_w),
        .data_valid      (data_valid_w),
        .data_idx        (data_idx_w),
        .fault_valid     (fault_valid_w),
        .fault_tag       (fault_tag_w),
        .fault_cause     (fault_cause_w),
        .fault_vaddr     (fault_vaddr_w),
        .drn_valid       (drn_valid_w),
        .drn_ready       (drn_ready),
        .drn_line        (drn_line_w),
        .drn_off         (drn_off_w),
        .drn_mask        (drn_mask_w),
        .drn_data        (drn_data_w),
        .drn_kind        (drn_kind_w),
        .drn_writes      (drn_writes_w),
        .drain           (drain_w),
        .cm_valid        (cm_valid_w),
        .cm_op           (cm_op_w),
        .cm_pa           (cm_pa_w),
        .cm_size         (cm_size_w),
        .cm_data         (cm_data_w),
        .cm_resolved     (cm_resolved_w),
        .cm_data_ok      (cm_data_ok_w),
        .cm_fault        (cm_fault_w),
        .cm_io           (cm_io_w)
    );

    // ========================================================================
    // Pointer and address helpers
    // ========================================================================
    function automatic int ptr_add(int ptr, int n);
        return (ptr + n) % (2 * DEPTH);
    endfunction

    function automatic int ptr_dist(int from, int to);
        return (to - from + 2 * DEPTH) % (2 * DEPTH);
    endfunction

    function automatic logic [PTR_W-1:0] ptr_vec(int ptr);
        return {ptr / DEPTH != 0, IDX_W'(ptr % DEPTH)};
    endfunction

    function automatic int vec_ptr(logic [PTR_W-1:0] v);
        return int'(v[PTR_W-1]) * DEPTH + int'(v[IDX_W-1:0]);
    endfunction

    function automatic int size_bytes(logic [1:0] size);
        return 1 << size;
    endfunction

    function automatic logic [127:0] span_mask(logic [63:0] va, logic [1:0] size);
        logic [127:0] m;
        m = '0;
        for (int b = 0; b < size_bytes(size); b++) m[int'(va[5:0])+b] = 1'b1;
        return m;
    endfunction

    function automatic bit crosses(logic [63:0] va, logic [1:0] size);
        return int'(va[5:0]) + size_bytes(size) > 64;
    endfunction

    function automatic logic [63:0] next_line_va(logic [63:0] va);
        return {va[63:6], 6'd0} + 64'd64;
    endfunction

    function automatic bit noncanon(logic [63:0] va);
        return !((va[63:47] == '0) || (va[63:47] == '1));
    endfunction

    function automatic bit is_store_like(logic [2:0] op);
        return op == `NB_OP_STORE || op == `NB_OP_SC || op == `NB_OP_AMO;
    endfunction

    // ========================================================================
    // DTLB model
    // ========================================================================
    typedef struct {
        logic [51:0] vpn;
        logic [35:0] ppn;
        logic [1:0]  fault;
        bit          io;
        bit          present;
        bit          hold_walk;
        bit          walk_same_cycle;
        longint      last_hit;
        longint      walk_due;
    } page_t;

    page_t  pages        [NUM_PAGES];
    longint cyc;
    int     tlb_requests;
    bit     tlb_evict_on;

    function automatic int page_of(logic [63:0] va);
        for (int p = 0; p < NUM_PAGES; p++) if (pages[p].vpn == va[63:12]) return p;
        return -1;
    endfunction

    function automatic logic [41:0] pa_line(logic [63:0] va);
        int p;
        p = page_of(va);
        if (p < 0) return '0;
        return {pages[p].ppn, va[11:6]};
    endfunction

    task automatic init_pages();
        logic [51:0] base_vpn;
        base_vpn = 52'h00000_0012_3400 + 52'($urandom_range(0, 255)) * 52'h10;
        for (int p = 0; p < NUM_PAGES; p++) begin
            pages[p].vpn             = base_vpn + p;
            pages[p].ppn             = {4'h0, $urandom()} + 36'(p) * 36'h1000;
            pages[p].fault           = `NB_TLB_OK;
            pages[p].io              = 1'b0;
            pages[p].present         = 1'b0;
            pages[p].hold_walk       = 1'b0;
            pages[p].walk_same_cycle = 1'b0;
            pages[p].last_hit        = -1;
            pages[p].walk_due        = -1;
        end
        pages[PG_ALIAS].ppn    = pages[PG_A].ppn;
        pages[PG_IO].io        = 1'b1;
        pages[PG_PFAULT].fault = `NB_TLB_PAGE;
        pages[PG_AFAULT].fault = `NB_TLB_ACCESS;
    endtask

    // ========================================================================
    // Reference model of the queue
    // ========================================================================
    typedef struct {
        bit          valid;
        int          ptr;
        logic [7:0]  tag;
        logic [2:0]  op;
        logic [1:0]  size;
        logic [10:0] ssit;
        logic [63:0] va;
        bit          sta_done;
        longint      sta_cycle;
        bit          std_done;
        bit          data_ok;
        logic [63:0] data;
        bit          resolved;
        bit          fault;
        bit          drn_hi;
    } entry_t;

    class sq_model;
        entry_t ent  [DEPTH];
        int     head;
        int     cmt;
        int     tail;

        function new();
            reset();
        endfunction

        function void reset();
            head = 0;
            cmt  = 0;
            tail = 0;
            foreach (ent[i]) ent[i] = '{default: 0};
        endfunction

        function bit mis_atomic(int i);
            return (ent[i].op == `NB_OP_SC || ent[i].op == `NB_OP_AMO) &&
                (ent[i].va % size_bytes(ent[i].size) != 0);
        endfunction

        function bit split(int i);
            return is_store_like(ent[i].op) && crosses(ent[i].va, ent[i].size) && !mis_atomic(i);
        endfunction

        function bit io(int i);
            int p;
            bit r;
            p = page_of(ent[i].va);
            r = (p >= 0) && pages[p].io;
            if (split(i)) begin
                p = page_of(next_line_va(ent[i].va));
                r = r || ((p >= 0) && pages[p].io);
            end
            return r;
        endfunction

        // fault of the lower half first, as the architecture reports it
        function bit expect_fault(int i, output logic [3:0] cause, output logic [63:0] vaddr);
            logic [63:0] va;
            int          p;
            va = ent[i].va;
            if (mis_atomic(i)) begin
                cause = `NB_CAUSE_ST_MISALIGN;
                vaddr = va;
                return 1;
            end
            for (int h = 0; h < 2; h++) begin
                if (h == 1) begin
                    if (!split(i)) break;
                    va = next_line_va(ent[i].va);
                end
                vaddr = va;
                if (noncanon(va)) begin
                    cause = `NB_CAUSE_ST_PAGE;
                    return 1;
                end
                p = page_of(va);
                if (pages[p].fault == `NB_TLB_PAGE) begin
                    cause = `NB_CAUSE_ST_PAGE;
                    return 1;
                end
                if (pages[p].fault == `NB_TLB_ACCESS) begin
                    cause = `NB_CAUSE_ST_ACCESS;
                    return 1;
                end
                if (pages[p].io && (ent[i].op == `NB_OP_SC || ent[i].op == `NB_OP_AMO)) begin
                    cause = `NB_CAUSE_ST_ACCESS;
                    return 1;
                end
            end
            return 0;
        endfunction

        function bit commit_ready(int i);
            return ent[i].fault || (ent[i].resolved && ent[i].data_ok);
        endfunction

        function int uncommitted();
            return ptr_dist(cmt, tail);
        endfunction

        function int count();
            return ptr_dist(head, tail);
        endfunction
    endclass

    sq_model m;

    // ========================================================================
    // Search expectation
    // ========================================================================
    typedef struct {
        bit               valid;
        bit               skip;
        int               winner;
        bit [2*DEPTH-1:0] maybe;
        bit               fwd;
        bit               wait_data;
        logic [63:0]      data;
        logic [7:0]       data_mask;
        bit               unres;
        logic [10:0]      unres_ssit;
        int               unres_dist;
        int               fwd_dist;
    } expect_t;

    typedef struct {
        bit          valid;
        logic [63:0] va;
        logic [1:0]  size;
        bit          hi;
        int          pos;
    } load_t;

    // Youngest older overlapping store decides. A split store still missing
    // a half may or may not be seen, depending on which half translated.
    function automatic expect_t expect_search(load_t ld, int head);
        expect_t         e;
        logic    [127:0] lspan;
        logic    [ 63:0] lmask;
        logic    [ 41:0] lline;
        int              loff;
        int              n;
        e        = '{default: 0};
        e.valid  = ld.valid;
        e.winner = -1;
        if (!ld.valid) return e;
        lspan = span_mask(ld.va, ld.size);
        lmask = ld.hi ? lspan[127:64] : lspan[63:0];
        lline = ld.hi ? pa_line(next_line_va(ld.va)) : pa_line(ld.va);
        loff  = ld.hi ? 0 : int'(ld.va[5:0]);
        n     = ptr_dist(head, ld.pos);
        for (int k = 0; k < n; k++) begin
            int           p;
            int           i;
            logic [127:0] sspan;
            bit           over_lo;
            bit           over_hi;
            p = ptr_add(head, k);
            i = p % DEPTH;
            if (!m.ent[i].valid || m.ent[i].ptr != p) begin
                e.skip = 1;
                return e;
            end
            if (!m.ent[i].resolved) begin
                if (!e.unres) e.unres_dist = n - k;
                e.unres      = 1;
                e.unres_ssit = m.ent[i].ssit;
            end
            if (!is_store_like(m.ent[i].op) || m.ent[i].fault || !m.ent[i].sta_done) continue;
            sspan = span_mask(m.ent[i].va, m.ent[i].size);
            over_lo = (pa_line(m.ent[i].va) == lline) && |(sspan[63:0] & lmask);
            over_hi = m.split(i) && (pa_line(next_line_va(m.ent[i].va)) == lline) &&
                |(sspan[127:64] & lmask);
            if (!(over_lo || over_hi)) continue;
            if (m.ent[i].resolved) begin
                bit covers;
                bit plain;
                e.winner    = p;
                e.fwd_dist  = n - k - 1;
                e.maybe     = '0;
                covers      = !m.split(i) && ((lmask & ~sspan[63:0]) == '0);
                plain       = (m.ent[i].op == `NB_OP_STORE) && !m.split(i) && !m.io(i);
                e.fwd       = covers && plain && m.ent[i].data_ok;
                e.wait_data = covers && plain && !m.ent[i].data_ok;
                e.data_mask = '0;
                for (int b = 0; b < 8; b++) begin
                    if (e.fwd && loff + b < 64 && lmask[loff+b]) begin
                        e.data_mask[b] = 1'b1;
                        e.data[b*8+:8] = m.ent[i].data[(loff+b-int'(m.ent[i].va[5:0]))*8+:8];
                    end
                end
            end else if (m.split(i)) begin
                e.maybe[p] = 1'b1;
            end
        end
        return e;
    endfunction

    // Distance from the load back to its bound: the later of the store after
    // the forwarding store and the oldest older unresolved store
    function automatic int expect_bound(expect_t e, bit forwarded);
        if (!e.unres) return 0;
        if (forwarded && e.fwd_dist < e.unres_dist) return e.fwd_dist;
        return e.unres_dist;
    endfunction

    // ========================================================================
    // Stimulus state
    // ========================================================================
    typedef enum int {
        MODE_IDLE,
        MODE_RANDOM,
        MODE_QUIESCE
    } mode_t;

    mode_t       mode;
    int          sta_pend     [$];
    int          std_pend     [$];
    int          sta_cur;
    int          std_cur;
    logic  [2:0] cready;
    bit          flush_hold;
    int          next_tag;
    int          errors;
    int          checks;
    int          fwd_seen;
    int          wait_seen;
    int          unres_seen;
    int          split_seen;
    int          reissue_seen;
    int          fault_seen;
    int          maybe_seen;
    int          bound_seen;
    int          drain_seen    [6];

    // directed controls
    typedef struct {
        logic [2:0]  op;
        logic [1:0]  size;
        logic [10:0] ssit;
        logic [63:0] va;
    } alloc_req_t;

    alloc_req_t        alloc_q          [    $];
    load_t             dir_load         [    2];
    longint            dir_load_cycle   [    2];
    bit                dir_commit;
    bit                dir_commit_fault;
    int                dir_drain_budget;
    bit                dir_drain_free;
    expect_t           exp_l3           [    2];
    load_t             load_l2          [    2];

    // results of the last L3 per port
    bit                last_fwd         [    2];
    bit                last_wait        [    2];
    bit                last_wait_data   [    2];
    bit                last_unres       [    2];
    int                last_bound       [    2];
    int                last_ptr         [    2];
    logic       [63:0] last_data        [    2];
    longint            last_cycle       [    2];
    longint            last_res_cycle   [DEPTH];
    longint            last_sta_cycle;
    int                last_sta_idx;

    task automatic fail(string msg);
        errors++;
        $error("cycle %0d: %s", cyc, msg);
    endtask

    // ========================================================================
    // Stimulus generation
    // ========================================================================
    function automatic logic [63:0] random_va(logic [1:0] size, bit for_load);
        int          p;
        int          line;
        int          off;
        int          r;
        logic [63:0] va;
        r = $urandom_range(0, 99);
        if (for_load) p = (r < 40) ? PG_A : (r < 70) ? PG_B : (r < 90) ? PG_ALIAS : PG_IO;
        else
            p = (r < 35) ? PG_A : (r < 60) ? PG_B : (r < 80) ? PG_ALIAS : (r < 92) ? PG_IO :
                 (r < 96) ? PG_PFAULT : PG_AFAULT;
        r = $urandom_range(0, 99);
        line = (r < 40) ? 1 : (r < 60) ? 2 : (r < 80) ? 63 : $urandom_range(0, 63);
        off = ($urandom_range(0, 3) == 0) ? $urandom_range(56, 63) :
            $urandom_range(0, 7) * 8 + (($urandom_range(0, 2) == 0) ? $urandom_range(0, 7) : 0);
        // no crossing out of the mapped range or into a page a load may not use
        if (p == PG_AFAULT || (for_load && p == PG_IO)) begin
            if (line == 63) line = 62;
        end
        va = {pages[p].vpn, 6'(line), 6'(off)};
        if (!for_load && $urandom_range(0, 199) == 0) va[55] = ~va[55];
        return va;
    endfunction

    function automatic alloc_req_t random_alloc();
        alloc_req_t a;
        int         r;
        r = $urandom_range(0, 99);
        a.op   = (r < 80) ? `NB_OP_STORE : (r < 86) ? `NB_OP_SC : (r < 92) ? `NB_OP_AMO :
                 `NB_OP_FENCE_TSO;
        a.size = (a.op == `NB_OP_SC || a.op == `NB_OP_AMO) ? 2'($urandom_range(2, 3)) :
            2'($urandom_range(0, 3));
        a.ssit = 11'($urandom());
        a.va = random_va(a.size, 0);
        if ((a.op == `NB_OP_SC || a.op == `NB_OP_AMO) && $urandom_range(0, 9) != 0) begin
            a.va = a.va & ~64'(size_bytes(a.size) - 1);
        end
        return a;
    endfunction

    function automatic load_t random_load();
        load_t ld;
        ld.valid = 1;
        ld.size  = 2'($urandom_range(0, 3));
        ld.va    = random_va(ld.size, 1);
        ld.hi    = crosses(ld.va, ld.size) && $urandom_range(0, 1);
        ld.pos   = ptr_add(m.head, $urandom_range(0, m.count()));
        return ld;
    endfunction

    function automatic int head_tag_now();
        if (m.uncommitted() > 0) return (int'(m.ent[m.cmt%DEPTH].tag) + 255) % 256;
        return (next_tag + 255) % 256;
    endfunction

    // drained kinds: store, IO store, SC, AMO, FENCE.TSO, faulted
    function automatic int drain_class(int i);
        if (m.ent[i].fault) return 5;
        if (m.ent[i].op == `NB_OP_FENCE_TSO) return 4;
        if (m.ent[i].op == `NB_OP_AMO) return 3;
        if (m.ent[i].op == `NB_OP_SC) return 2;
        return m.io(i) ? 1 : 0;
    endfunction

    function automatic int tag_age(int tag, int base);
        return (tag - base + 256) % 256;
    endfunction

    // ========================================================================
    // Per-cycle model update, checks and drive
    // ========================================================================
    bit          flush_now;
    bit          flushed_last;
    logic [ 7:0] flush_tag_now;
    int          commit_now;
    int          alloc_n_now;
    int          alloc_idx_now [    4];
    bit          sta_drv;
    int          sta_drv_idx;
    bit          std_drv;
    int          std_drv_idx;
    logic [63:0] std_drv_data;
    int          pred_now      [    2];
    logic [63:0] alloc_q_va    [    4];
    logic [63:0] planned_data  [DEPTH];

    always @(posedge clk) begin
        if (cyc > WATCHDOG)
            $fatal(1, "FAIL tb_store_queue: DEPTH %0d watchdog at cycle %0d", DEPTH, cyc);
        if (rst) begin
            cyc = cyc + 1;
        end else begin
            step();
        end
    end

    task automatic step();
        int      head_c;
        int      cmt_c;
        int      htag;
        bit      removed[DEPTH];
        expect_t e_now  [    2];

        cyc    = cyc + 1;
        head_c = m.head;
        cmt_c  = m.cmt;
        htag   = head_tag_now();
        foreach (removed[i]) removed[i] = 0;

        // --------------------------------------------------------------------
        // Checks on state as of this cycle
        // --------------------------------------------------------------------
        for (int p = 0; p < 2; p++) begin
            int i;
            bit exp_pend;
            i = pred_now[p] % DEPTH;
            exp_pend = m.ent[i].valid && m.ent[i].ptr == pred_now[p] && !m.ent[i].resolved &&
                       ptr_dist(m.head, m.ent[i].ptr) < m.count();
            if (pred_pending[p] !== exp_pend)
                fail($sformatf("pred_pending[%0d] %b expected %b", p, pred_pending[p], exp_pend));
        end

        for (int k = 0; k < 4; k++) begin
            bit exp_v;
            exp_v = k < m.uncommitted();
            if (cmt_valid[k] !== exp_v)
                fail($sformatf("cmt_valid[%0d] %b expected %b", k, cmt_valid[k], exp_v));
            if (exp_v && cmt_tags[k*8+:8] !== m.ent[ptr_add(m.cmt, k)%DEPTH].tag)
                fail($sformatf("cmt_tags[%0d]", k));
        end

        if (cm_valid !== (m.uncommitted() > 0)) fail("cm_valid");
        if (m.uncommitted() > 0) begin
            int i;
            i = m.cmt % DEPTH;
            if (cm_op !== m.ent[i].op || cm_size !== m.ent[i].size) fail("cm_op or cm_size");
            if (cm_resolved !== m.ent[i].resolved || cm_data_ok !== m.ent[i].data_ok ||
                cm_fault !== m.ent[i].fault)
                fail("cm state");
            if (m.ent[i].data_ok && is_store_like(m.ent[i].op) && cm_data !== m.ent[i].data)
                fail("cm_data");
            if (m.ent[i].resolved && !m.ent[i].fault && is_store_like(m.ent[i].op)) begin
                if (cm_pa !== {pa_line(m.ent[i].va), m.ent[i].va[5:0]}) fail("cm_pa");
                if (cm_io !== m.io(i)) fail("cm_io");
            end
        end

        if (drn_valid !== (m.head != m.cmt))
            fail($sformatf("drn_valid %b with %0d committed", drn_valid, ptr_dist(m.head, m.cmt)));

        // stores, SC and AMO write memory unless they faulted
        begin
            bit exp_writes;
            exp_writes = 0;
            if (m.head != m.cmt) begin
                int i;
                i          = m.head % DEPTH;
                exp_writes = is_store_like(m.ent[i].op) && !m.ent[i].fault;
            end
            if (drn_writes !== exp_writes)
                fail($sformatf("drn_writes %b expected %b", drn_writes, exp_writes));
        end

        // --------------------------------------------------------------------
        // Flush removal vector
        // --------------------------------------------------------------------
        if (flush_now) begin
            int keep;
            keep = 0;
            for (int k = 0; k < m.count(); k++) begin
                int p;
                int i;
                p = ptr_add(m.head, k);
                i = p % DEPTH;
                if (ptr_dist(
                        m.cmt, p
                    ) < m.uncommitted() && tag_age(
                        m.ent[i].tag, htag
                    ) >= tag_age(
                        flush_tag_now, htag
                    )) begin
                    removed[i] = 1;
                end else begin
                    if (keep != k) fail("flush removed a non-suffix");
                    keep++;
                end
            end
        end

        // kept entries, counted in the cycle after a flush
        if (flushed_last && (flush_keep !== m.count()))
            fail($sformatf("flush_keep %0d expected %0d", flush_keep, m.count()));

        // --------------------------------------------------------------------
        // Resolve and fault events
        // --------------------------------------------------------------------
        if (fault_valid && !res_valid) fail("fault without resolve");
        if (res_valid) begin
            int          p;
            int          i;
            logic [ 3:0] cause;
            logic [63:0] vaddr;
            bit          ef;
            p = vec_ptr(res_ptr);
            i = p % DEPTH;
            if (!m.ent[i].valid || m.ent[i].ptr != p || removed[i]) fail("resolve of a dead entry");
            else if (!m.ent[i].sta_done) fail("resolve before address issue");
            else if (m.ent[i].resolved) fail("second resolve");
            else begin
                ef = m.expect_fault(i, cause, vaddr);
                if (fault_valid !== ef)
                    fail($sformatf("entry %0d fault %b expected %b", i, fault_valid, ef));
                if (ef && fault_valid) begin
                    if (fault_tag !== m.ent[i].tag) fail("fault_tag");
                    if (fault_cause !== cause)
                        fail($sformatf("fault_cause %0d expected %0d", fault_cause, cause));
                    if (fault_vaddr !== vaddr)
                        fail($sformatf("fault_vaddr %h expected %h", fault_vaddr, vaddr));
                    fault_seen++;
                end
                if (!ef) begin
                    // each half must have had a hit since the address issued
                    if (pages[page_of(m.ent[i].va)].last_hit < m.ent[i].sta_cycle + 2)
                        fail("resolved without a first-half translation");
                    if (m.split(i)) begin
                        split_seen++;
                        if (pages[page_of(
                                next_line_va(m.ent[i].va)
                            )].last_hit < m.ent[i].sta_cycle + 2)
                            fail("resolved without a second-half translation");
                    end
                end
                m.ent[i].resolved = 1;
                m.ent[i].fault    = fault_valid;
                last_res_cycle[i] = cyc;
            end
        end

        // --------------------------------------------------------------------
        // Data and address handshakes
        // --------------------------------------------------------------------
        if (data_valid !== (std_drv && s_std_ready)) fail("data_valid");
        if (std_drv && s_std_ready) begin
            if (data_idx !== IDX_W'(std_drv_idx)) fail("data_idx");
            if (!removed[std_drv_idx] && m.ent[std_drv_idx].valid) begin
                m.ent[std_drv_idx].data_ok = 1;
                m.ent[std_drv_idx].data    = std_drv_data;
            end
            std_cur = -1;
        end

        if (sta_drv && s_sta_ready) begin
            if (!removed[sta_drv_idx] && m.ent[sta_drv_idx].valid) begin
                m.ent[sta_drv_idx].sta_done  = 1;
                m.ent[sta_drv_idx].sta_cycle = cyc;
                last_sta_cycle               = cyc;
                last_sta_idx                 = sta_drv_idx;
            end
            sta_cur = -1;
        end

        // --------------------------------------------------------------------
        // Drain
        // --------------------------------------------------------------------
        if (drain && !(drn_valid && drn_ready)) fail("drain without handshake");
        if (drn_valid && drn_ready && m.head != m.cmt) begin
            int           i;
            logic [  1:0] kind;
            bit           last;
            logic [127:0] sspan;
            i = m.head % DEPTH;
            kind = (m.ent[i].op == `NB_OP_FENCE_TSO) ? `NB_DRN_BARRIER :
                   (m.ent[i].op != `NB_OP_STORE || m.ent[i].fault) ? `NB_DRN_NOOP :
                   m.io(i) ? `NB_DRN_IO : `NB_DRN_STORE;
            if (drn_kind !== kind) fail($sformatf("drn_kind %0d expected %0d", drn_kind, kind));
            last = !(kind inside {`NB_DRN_STORE, `NB_DRN_IO}) || !m.split(i) || m.ent[i].drn_hi;
            if (drain !== last) fail("drain on the wrong half");
            if (kind inside {`NB_DRN_STORE, `NB_DRN_IO}) begin
                sspan = span_mask(m.ent[i].va, m.ent[i].size);
                if (!m.ent[i].drn_hi) begin
                    if (drn_line !== pa_line(m.ent[i].va) || drn_mask !== sspan[63:0])
                        fail("drain first half");
                end else begin
                    if (drn_line !== pa_line(
                            next_line_va(m.ent[i].va)
                        ) || drn_mask !== sspan[127:64])
                        fail("drain second half");
                end
                if (drn_off !== m.ent[i].va[5:0] || drn_data !== m.ent[i].data) fail("drain data");
            end
            if (last) begin
                drain_seen[drain_class(i)]++;
                m.ent[i].drn_hi = 0;
                m.head          = ptr_add(m.head, 1);
                if (dir_drain_budget > 0) dir_drain_budget--;
            end else begin
                m.ent[i].drn_hi = 1;
            end
        end

        // --------------------------------------------------------------------
        // Commit, flush and allocation
        // --------------------------------------------------------------------
        if (commit_now > m.uncommitted()) fail("tb committed past the tail");
        m.cmt = ptr_add(m.cmt, commit_now);

        flushed_last = flush_now;
        if (flush_now) begin
            int keep;
            keep = 0;
            for (int k = 0; k < m.count(); k++) begin
                int i;
                i = ptr_add(m.head, k) % DEPTH;
                if (removed[i]) m.ent[i].valid = 0;
                else keep++;
            end
            m.tail   = ptr_add(m.head, keep);
            next_tag = flush_tag_now;
            sta_pend = sta_pend.find(x) with (!removed[x]);
            std_pend = std_pend.find(x) with (!removed[x]);
            if (sta_cur >= 0 && removed[sta_cur]) sta_cur = -1;
            if (std_cur >= 0 && removed[std_cur]) std_cur = -1;
        end

        // ready count as of the next cycle, before this cycle's allocations
        begin
            int run;
            run = 0;
            for (int k = 0; k < 4 && k < m.uncommitted(); k++) begin
                if (!m.commit_ready(ptr_add(m.cmt, k) % DEPTH)) break;
                run++;
            end
            if (ready_n !== run) fail($sformatf("ready_n %0d expected %0d", ready_n, run));
        end

        for (int k = 0; k < alloc_n_now; k++) begin
            int i;
            i = alloc_idx_now[k];
            if (m.count() >= DEPTH) fail("tb allocated into a full queue");
            m.ent[i]        = '{default: 0};
            m.ent[i].valid  = 1;
            m.ent[i].ptr    = m.tail;
            m.ent[i].tag    = alloc_tag[k*8+:8];
            m.ent[i].op     = alloc_op[k*3+:3];
            m.ent[i].size   = alloc_size[k*2+:2];
            m.ent[i].ssit   = alloc_ssit[k*11+:11];
            m.ent[i].va     = alloc_q_va[k];
            planned_data[i] = {$urandom(), $urandom()};
            if (m.ent[i].op == `NB_OP_FENCE_TSO) begin
                m.ent[i].resolved = 1;
                m.ent[i].data_ok  = 1;
            end else if (mode != MODE_IDLE) begin
                sta_pend.push_back(i);
                std_pend.push_back(i);
            end
            m.tail = ptr_add(m.tail, 1);
        end

        // --------------------------------------------------------------------
        // Search results (L3) and new expectations (L2)
        // --------------------------------------------------------------------
        for (int p = 0; p < 2; p++) begin
            bit          fwd;
            bit          wt;
            bit          wd;
            int          ptr;
            logic [63:0] data;
            fwd               = srch_fwd[p];
            wt                = srch_wait[p];
            wd                = srch_wait_data[p];
            ptr               = vec_ptr(srch_wait_ptr[p*PTR_W+:PTR_W]);
            data              = srch_data[p*64+:64];
            last_fwd[p]       = fwd;
            last_wait[p]      = wt;
            last_wait_data[p] = wd;
            last_unres[p]     = srch_unres[p];
            last_bound[p]     = int'(srch_bound[p*PTR_W+:PTR_W]);
            last_ptr[p]       = ptr;
            last_data[p]      = data;
            last_cycle[p]     = cyc;
            if (!exp_l3[p].valid) begin
                if (fwd || wt || srch_unres[p] || last_bound[p] != 0)
                    fail($sformatf("port %0d result without a search", p));
            end else if (!exp_l3[p].skip) begin
                checks++;
                if (srch_unres[p] !== exp_l3[p].unres)
                    fail($sformatf(
                         "port %0d srch_unres %b expected %b", p, srch_unres[p], exp_l3[p].unres));
                else if (exp_l3[p].unres && srch_unres_ssit[p*11+:11] !== exp_l3[p].unres_ssit)
                    fail($sformatf("port %0d srch_unres_ssit", p));
                if (exp_l3[p].unres) unres_seen++;
                begin
                    int want;
                    want = expect_bound(exp_l3[p], fwd && ptr == exp_l3[p].winner);
                    if (last_bound[p] != want)
                        fail($sformatf(
                             "port %0d srch_bound %0d expected %0d", p, last_bound[p], want));
                    if (exp_l3[p].unres && fwd) bound_seen++;
                end
                if (!(fwd || wt)) begin
                    if (exp_l3[p].winner >= 0)
                        fail($sformatf("port %0d missed store ptr %0d", p, exp_l3[p].winner));
                end else if (ptr == exp_l3[p].winner) begin
                    if (fwd !== exp_l3[p].fwd)
                        fail($sformatf(
                             "port %0d fwd %b expected %b ptr %0d", p, fwd, exp_l3[p].fwd, ptr));
                    if (wd !== exp_l3[p].wait_data)
                        fail($sformatf(
                             "port %0d wait_data %b expected %b", p, wd, exp_l3[p].wait_data));
                    if (fwd) begin
                        fwd_seen++;
                        for (int b = 0; b < 8; b++) begin
                            if (exp_l3[p].data_mask[b] && data[b*8+:8] !== exp_l3[p].data[b*8+:8])
                                fail($sformatf(
                                     "port %0d forward byte %0d %h expected %h",
                                     p,
                                     b,
                                     data[b*8+:8],
                                     exp_l3[p].data[b*8+:8]
                                     ));
                        end
                    end else begin
                        wait_seen++;
                    end
                end else if (exp_l3[p].maybe[ptr]) begin
                    maybe_seen++;
                    if (!wt || wd) fail($sformatf("port %0d partial split store must wait", p));
                end else begin
                    fail($sformatf("port %0d chose ptr %0d expected %0d", p, ptr, exp_l3[p].winner
                         ));
                end
            end
            e_now[p]  = expect_search(load_l2[p], head_c);
            exp_l3[p] = e_now[p];
        end

        // --------------------------------------------------------------------
        // DTLB requests and walks
        // --------------------------------------------------------------------
        walk_done <= 1'b0;
        if (m_tlb_req_valid) begin
            int pg;
            tlb_requests++;
            if (m_tlb_req_store !== 1'b1) fail("store DTLB request not marked store");
            pg = page_of(m_tlb_req_vaddr);
            if (pg < 0) begin
                if (!noncanon(m_tlb_req_vaddr))
                    fail($sformatf("DTLB request to unmapped %h", m_tlb_req_vaddr));
                m_tlb_resp_hit   <= 1'($urandom());
                m_tlb_resp_paddr <= 48'({$urandom(), $urandom()});
                m_tlb_resp_fault <= `NB_TLB_OK;
                m_tlb_resp_io    <= 1'b0;
            end else if (pages[pg].present) begin
                m_tlb_resp_hit   <= 1'b1;
                m_tlb_resp_paddr <= {pages[pg].ppn, m_tlb_req_vaddr[11:0]};
                m_tlb_resp_fault <= pages[pg].fault;
                m_tlb_resp_io    <= pages[pg].io;
                pages[pg].last_hit = cyc + 1;
            end else begin
                m_tlb_resp_hit   <= 1'b0;
                m_tlb_resp_paddr <= 48'({$urandom(), $urandom()});
                m_tlb_resp_fault <= `NB_TLB_OK;
                m_tlb_resp_io    <= 1'($urandom());
                if (pages[pg].walk_same_cycle) begin
                    pages[pg].walk_same_cycle = 0;
                    pages[pg].present         = 1;
                    walk_done <= 1'b1;
                end else if (!pages[pg].hold_walk && pages[pg].walk_due < 0) begin
                    pages[pg].walk_due = cyc + 2 + $urandom_range(0, 6);
                end
            end
        end else begin
            m_tlb_resp_hit   <= 1'($urandom());
            m_tlb_resp_paddr <= 48'({$urandom(), $urandom()});
            m_tlb_resp_fault <= 2'($urandom());
            m_tlb_resp_io    <= 1'($urandom());
        end
        for (int pg = 0; pg < NUM_PAGES; pg++) begin
            if (pages[pg].walk_due == cyc + 1) begin
                pages[pg].walk_due = -1;
                pages[pg].present  = 1;
                walk_done <= 1'b1;
            end
        end
        if (tlb_evict_on && $urandom_range(0, 59) == 0) begin
            pages[$urandom_range(0, NUM_PAGES-1)].present = 0;
        end

        drive_next();
    endtask

    // ========================================================================
    // Next-cycle inputs
    // ========================================================================

    logic [$bits(alloc_valid)-1:0] alloc_valid_n;
    logic [  $bits(alloc_ptr)-1:0] alloc_ptr_n;
    logic [  $bits(alloc_tag)-1:0] alloc_tag_n;
    logic [   $bits(alloc_op)-1:0] alloc_op_n;
    logic [ $bits(alloc_size)-1:0] alloc_size_n;
    logic [ $bits(alloc_ssit)-1:0] alloc_ssit_n;
    logic [ $bits(srch_valid)-1:0] srch_valid_n;
    logic [  $bits(srch_line)-1:0] srch_line_n;
    logic [  $bits(srch_mask)-1:0] srch_mask_n;
    logic [   $bits(srch_off)-1:0] srch_off_n;
    logic [$bits(srch_sq_pos)-1:0] srch_sq_pos_n;
    logic [   $bits(pred_ptr)-1:0] pred_ptr_n;

    task automatic drive_next();
        int n;
        int free;
        int htag;

        // whole vectors are built here and driven once at the end
        alloc_valid_n = alloc_valid;
        alloc_ptr_n   = alloc_ptr;
        alloc_tag_n   = alloc_tag;
        alloc_op_n    = alloc_op;
        alloc_size_n  = alloc_size;
        alloc_ssit_n  = alloc_ssit;
        srch_valid_n  = srch_valid;
        srch_line_n   = srch_line;
        srch_mask_n   = srch_mask;
        srch_off_n    = srch_off;
        srch_sq_pos_n = srch_sq_pos;
        pred_ptr_n    = pred_ptr;

        // commit-ready count as the queue control would register it
        if (flush_now) cready = 0;
        else cready = ready_n;

        // flush, or trap at a faulting head
        flush_now  = 0;
        commit_now = 0;
        if (mode != MODE_IDLE && !flush_hold && m.uncommitted() > 0) begin
            htag = head_tag_now();
            if (cready > 0 && m.ent[m.cmt%DEPTH].fault) begin
                flush_now     = 1;
                flush_tag_now = m.ent[m.cmt%DEPTH].tag;
            end else if (mode == MODE_RANDOM && $urandom_range(0, 59) == 0) begin
                int k;
                k             = $urandom_range(0, m.uncommitted() - 1);
                flush_now     = 1;
                flush_tag_now = m.ent[ptr_add(m.cmt, k)%DEPTH].tag;
                if (k > 0 && $urandom_range(0, 1)) flush_tag_now = flush_tag_now - 1;
            end
        end
        if (!flush_now && cready > 0 && (mode != MODE_IDLE || dir_commit)) begin
            int limit;
            limit = (mode == MODE_RANDOM) ? $urandom_range(0, cready) : cready;
            for (int k = 0; k < limit; k++) begin
                if (m.ent[ptr_add(m.cmt, k)%DEPTH].fault && !dir_commit_fault) break;
                commit_now++;
            end
        end
        flush_valid <= flush_now;
        flush_tag   <= flush_now ? flush_tag_now : 8'($urandom());
        commit_n    <= 3'(commit_now);

        // allocation, never in or right after a flush cycle
        alloc_n_now = 0;
        free        = DEPTH - m.count();
        if (mode == MODE_RANDOM && alloc_q.size() < 4) begin
            repeat (4) alloc_q.push_back(random_alloc());
        end
        if (!flush_now && !flush_valid && mode != MODE_QUIESCE) begin
            n = (mode == MODE_RANDOM) ? $urandom_range(0, 4) : 4;
            if (n > free) n = free;
            if (n > alloc_q.size()) n = alloc_q.size();
            if (tag_age(next_tag, head_tag_now()) > 180) n = 0;
            alloc_n_now = n;
        end
        alloc_valid_n = '0;
        for (int k = 0; k < 4; k++) begin
            alloc_ptr_n[k*PTR_W+:PTR_W]                    = PTR_W'($urandom());
            alloc_tag_n[k*8+:8]                            = 8'($urandom());
            alloc_op_n[k*3+:3]                             = 3'($urandom());
            alloc_size_n[k*2+:2]                           = 2'($urandom());
            alloc_ssit_n[k*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W] = 11'($urandom());
        end
        for (int k = 0; k < alloc_n_now; k++) begin
            alloc_req_t a;
            a = alloc_q.pop_front();
            next_tag = (next_tag + ((mode == MODE_RANDOM) ? $urandom_range(2, 3) : 2)) % 256;
            alloc_idx_now[k] = ptr_add(m.tail, k) % DEPTH;
            alloc_q_va[k] = a.va;
            alloc_valid_n[k] = 1'b1;
            alloc_ptr_n[k*PTR_W+:PTR_W] = ptr_vec(ptr_add(m.tail, k));
            alloc_tag_n[k*8+:8] = 8'(next_tag);
            alloc_op_n[k*3+:3] = a.op;
            alloc_size_n[k*2+:2] = a.size;
            alloc_ssit_n[k*`NB_SSIT_IDX_W+:`NB_SSIT_IDX_W] = a.ssit;
        end

        // pointers and head tag as seen in the next cycle
        head_ptr <= ptr_vec(m.head);
        cmt_ptr  <= ptr_vec(m.cmt);
        tail_ptr <= ptr_vec(m.tail);
        head_tag <= 8'(head_tag_now());

        // store address, held until taken
        if (sta_cur < 0 && sta_pend.size() > 0 && (mode != MODE_RANDOM || $urandom_range(
                0, 3
            ) != 0)) begin
            int k;
            k       = (mode == MODE_RANDOM) ? $urandom_range(0, sta_pend.size() - 1) : 0;
            sta_cur = sta_pend[k];
            sta_pend.delete(k);
        end
        sta_drv     = (sta_cur >= 0);
        sta_drv_idx = sta_cur;
        s_sta_valid <= sta_drv;
        if (sta_drv) begin
            logic [63:0] off;
            off = ($urandom_range(0, 1)) ? 64'($urandom_range(0, 4095)) : {$urandom(), $urandom()};
            s_sta_tag    <= m.ent[sta_cur].tag;
            s_sta_sq_idx <= IDX_W'(sta_cur);
            s_sta_offset <= off;
            s_sta_base   <= m.ent[sta_cur].va - off;
        end else begin
            s_sta_tag    <= 8'($urandom());
            s_sta_sq_idx <= IDX_W'($urandom());
            s_sta_offset <= {$urandom(), $urandom()};
            s_sta_base   <= {$urandom(), $urandom()};
        end

        // store data
        if (std_cur < 0 && std_pend.size() > 0 && (mode != MODE_RANDOM || $urandom_range(
                0, 2
            ) != 0)) begin
            int k;
            k       = (mode == MODE_RANDOM) ? $urandom_range(0, std_pend.size() - 1) : 0;
            std_cur = std_pend[k];
            std_pend.delete(k);
        end
        std_drv      = (std_cur >= 0);
        std_drv_idx  = std_cur;
        std_drv_data = std_drv ? planned_data[std_cur] : {$urandom(), $urandom()};
        s_std_valid  <= std_drv;
        s_std_sq_idx <= std_drv ? IDX_W'(std_cur) : IDX_W'($urandom());
        s_std_data   <= std_drv_data;

        // drain ready
        if (mode == MODE_RANDOM) drn_ready <= ($urandom_range(0, 9) < 7);
        else drn_ready <= dir_drain_free || dir_drain_budget > 0 || mode == MODE_QUIESCE;

        // searches
        for (int p = 0; p < 2; p++) begin
            load_t ld;
            ld = '{default: 0};
            if (dir_load[p].valid && dir_load_cycle[p] <= cyc + 1) begin
                ld                = dir_load[p];
                dir_load[p].valid = 0;
            end else if (mode == MODE_RANDOM && $urandom_range(0, 9) < 6) begin
                ld = random_load();
            end
            load_l2[p]      = ld;
            srch_valid_n[p] = ld.valid;
            if (ld.valid) begin
                logic [127:0] sp;
                sp = span_mask(ld.va, ld.size);
                srch_line_n[p*42+:42] = ld.hi ? pa_line(next_line_va(ld.va)) : pa_line(ld.va);
                srch_mask_n[p*64+:64] = ld.hi ? sp[127:64] : sp[63:0];
                srch_off_n[p*6+:6] = ld.hi ? 6'd0 : ld.va[5:0];
                srch_sq_pos_n[p*PTR_W+:PTR_W] = ptr_vec(ld.pos);
            end else begin
                srch_line_n[p*42+:42]         = 42'({$urandom(), $urandom()});
                srch_mask_n[p*64+:64]         = {$urandom(), $urandom()};
                srch_off_n[p*6+:6]            = 6'($urandom());
                srch_sq_pos_n[p*PTR_W+:PTR_W] = PTR_W'($urandom());
            end

            // predicted store, around the live range
            pred_now[p] = ptr_add(m.head + 2 * DEPTH - 2, $urandom_range(0, m.count() + 4));
            if ($urandom_range(0, 3) == 0) pred_now[p] = ptr_add(pred_now[p], DEPTH);
            pred_ptr_n[p*PTR_W+:PTR_W] = ptr_vec(pred_now[p]);
        end

        alloc_valid <= alloc_valid_n;
        alloc_ptr   <= alloc_ptr_n;
        alloc_tag   <= alloc_tag_n;
        alloc_op    <= alloc_op_n;
        alloc_size  <= alloc_size_n;
        alloc_ssit  <= alloc_ssit_n;
        srch_valid  <= srch_valid_n;
        srch_line   <= srch_line_n;
        srch_mask   <= srch_mask_n;
        srch_off    <= srch_off_n;
        srch_sq_pos <= srch_sq_pos_n;
        pred_ptr    <= pred_ptr_n;

    endtask

    // ========================================================================
    // Reset
    // ========================================================================
    task automatic reset_all(int cycles);
        rst <= 1'b1;
        m.reset();
        sta_pend.delete();
        std_pend.delete();
        alloc_q.delete();
        sta_cur          = -1;
        std_cur          = -1;
        sta_drv          = 0;
        std_drv          = 0;
        flush_now        = 0;
        flushed_last     = 0;
        commit_now       = 0;
        alloc_n_now      = 0;
        cready           = 0;
        next_tag         = $urandom_range(0, 255);
        dir_commit       = 0;
        dir_commit_fault = 0;
        dir_drain_budget = 0;
        dir_drain_free   = 0;
        for (int p = 0; p < 2; p++) begin
            exp_l3[p]   = '{default: 0};
            load_l2[p]  = '{default: 0};
            dir_load[p] = '{default: 0};
            pred_now[p] = 0;
        end
        foreach (pages[p]) begin
            pages[p].walk_due = -1;
            pages[p].present  = 0;
        end
        s_sta_valid <= 1'b0;
        s_std_valid <= 1'b0;
        alloc_valid <= '0;
        flush_valid <= 1'b0;
        commit_n    <= '0;
        srch_valid  <= '0;
        drn_ready   <= 1'b0;
        walk_done   <= 1'b0;
        head_ptr    <= '0;
        cmt_ptr     <= '0;
        tail_ptr    <= '0;
        head_tag    <= 8'((next_tag + 255) % 256);
        pred_ptr    <= '0;
        repeat (cycles) @(posedge clk);
        rst <= 1'b0;
        @(posedge clk);
        // the first cycle after reset drives the same idle inputs
    endtask

    // ========================================================================
    // Directed helpers
    // ========================================================================
    task automatic wait_cycles(int n);
        repeat (n) @(negedge clk);
    endtask

    task automatic d_alloc(logic [2:0] op, logic [1:0] size, logic [63:0] va, output int idx);
        alloc_req_t a;
        a.op   = op;
        a.size = size;
        a.ssit = 11'($urandom());
        a.va   = va;
        idx    = m.tail % DEPTH;
        @(negedge clk);
        idx = ptr_add(m.tail, alloc_q.size()) % DEPTH;
        alloc_q.push_back(a);
        while (alloc_q.size() > 0) @(negedge clk);
        @(negedge clk);
    endtask

    task automatic d_issue(int idx, logic [63:0] data);
        @(negedge clk);
        sta_pend.push_back(idx);
        std_pend.push_back(idx);
        planned_data[idx] = data;
    endtask

    task automatic d_wait_resolved(int idx, int limit);
        int n;
        n = 0;
        while (!m.ent[idx].resolved && n < limit) begin
            @(negedge clk);
            n++;
        end
        if (!m.ent[idx].resolved)
            fail($sformatf("entry %0d not resolved after %0d cycles", idx, limit));
    endtask

    task automatic d_wait_data(int idx);
        while (!m.ent[idx].data_ok) @(negedge clk);
    endtask

    // search in the cycle after the next negedge, result two cycles later
    task automatic d_search(int port, logic [63:0] va, logic [1:0] size, bit hi, int pos);
        @(negedge clk);
        dir_load[port].valid = 1;
        dir_load[port].va    = va;
        dir_load[port].size  = size;
        dir_load[port].hi    = hi;
        dir_load[port].pos   = pos;
        dir_load_cycle[port] = 0;
        repeat (3) @(negedge clk);
    endtask

    task automatic d_expect(int port, string name, bit fwd, bit wt, int ptr, bit unres);
        if (last_fwd[port] !== fwd || last_wait[port] !== wt || last_unres[port] !== unres ||
            ((fwd || wt) && last_ptr[port] != ptr)) begin
            fail($sformatf(
                 "%s: fwd %b wait %b ptr %0d unres %b, expected fwd %b wait %b ptr %0d unres %b",
                 name,
                 last_fwd[port],
                 last_wait[port],
                 last_ptr[port],
                 last_unres[port],
                 fwd,
                 wt,
                 ptr,
                 unres
                 ));
        end
    endtask

    task automatic d_commit_drain_all();
        dir_commit     = 1;
        dir_drain_free = 1;
        while (m.count() > 0) @(negedge clk);
        dir_commit     = 0;
        dir_drain_free = 0;
    endtask

    function automatic logic [63:0] va_at(int pg, int line, int off);
        return {pages[pg].vpn, 6'(line), 6'(off)};
    endfunction

    // ========================================================================
    // Directed cases
    // ========================================================================

    // 8-byte load over two older 4-byte stores
    task automatic t_straddle();
        int          a;
        int          b;
        int          pos;
        logic [63:0] x;
        reset_all(4);
        pages[PG_A].present = 1;
        x                   = va_at(PG_A, 5, 8);
        d_alloc(`NB_OP_STORE, `NB_SZ_WORD, x, a);
        d_alloc(`NB_OP_STORE, `NB_SZ_WORD, x + 4, b);
        d_issue(a, 64'h1111_1111_aaaa_aaaa);
        d_issue(b, 64'h2222_2222_bbbb_bbbb);
        d_wait_resolved(a, 50);
        d_wait_resolved(b, 50);
        d_wait_data(b);
        pos = m.tail;
        d_search(0, x, `NB_SZ_DOUBLE, 0, pos);
        d_expect(0, "straddle, both queued", 0, 1, m.ent[b].ptr, 0);
        dir_commit = 1;
        while (m.uncommitted() > 0) @(negedge clk);
        dir_drain_budget = 1;
        while (m.head != m.ent[b].ptr) @(negedge clk);
        d_search(1, x, `NB_SZ_DOUBLE, 0, pos);
        d_expect(1, "straddle, first drained", 0, 1, m.ent[b].ptr, 0);
        dir_drain_budget = 1;
        while (m.head != pos) @(negedge clk);
        d_search(0, x, `NB_SZ_DOUBLE, 0, pos);
        d_expect(0, "straddle, both drained", 0, 0, 0, 0);
        $display("DEPTH %0d: case straddle done", DEPTH);
    endtask

    // split store whose second half misses, younger load to the second line
    task automatic t_split_miss();
        int            s;
        int            pos;
        logic   [63:0] x;
        longint        reqs;
        reset_all(4);
        pages[PG_A].present   = 1;
        pages[PG_B].present   = 0;
        pages[PG_B].hold_walk = 1;
        x                     = va_at(PG_A, 63, 60);
        d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, x, s);
        d_issue(s, 64'h8877_6655_4433_2211);
        wait_cycles(12);
        if (m.ent[s].resolved) fail("split store resolved with its second half missing");
        pos = m.tail;
        d_search(0, va_at(PG_B, 0, 0), `NB_SZ_WORD, 0, pos);
        d_expect(0, "second line, second half missing", 0, 0, 0, 1);
        d_search(1, va_at(PG_A, 63, 60), `NB_SZ_WORD, 0, pos);
        if (!last_unres[1] || last_fwd[1]) fail("first line of a half-translated store");
        reqs                  = tlb_requests;
        pages[PG_B].hold_walk = 0;
        pages[PG_B].walk_due  = cyc + 2;
        d_wait_resolved(s, 40);
        if (tlb_requests - reqs != 1)
            fail($sformatf("re-issue took %0d DTLB requests", tlb_requests - reqs));
        d_search(0, va_at(PG_B, 0, 0), `NB_SZ_WORD, 0, pos);
        d_expect(0, "second line after re-issue", 0, 1, m.ent[s].ptr, 0);
        d_commit_drain_all();
        $display("DEPTH %0d: case split_miss done", DEPTH);
    endtask

    // DTLB miss and re-issue, walk-done in the miss response cycle
    task automatic t_miss_reissue();
        int          s;
        int          t;
        logic [63:0] x;
        reset_all(4);
        pages[PG_ALIAS].hold_walk = 1;
        x                         = va_at(PG_ALIAS, 3, 16);
        d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, x, s);
        d_alloc(`NB_OP_STORE, `NB_SZ_WORD, va_at(PG_ALIAS, 4, 0), t);
        d_issue(s, 64'h0123_4567_89ab_cdef);
        wait_cycles(10);
        if (m.ent[s].resolved) fail("resolved on a DTLB miss");
        d_search(0, x, `NB_SZ_DOUBLE, 0, m.tail);
        d_expect(0, "younger load behind a missed store", 0, 0, 0, 1);
        pages[PG_ALIAS].hold_walk = 0;
        pages[PG_ALIAS].walk_due  = cyc + 2;
        d_wait_resolved(s, 40);
        d_wait_data(s);
        d_search(0, x, `NB_SZ_DOUBLE, 0, ptr_add(m.ent[s].ptr, 1));
        d_expect(0, "forward after re-issue", 1, 0, m.ent[s].ptr, 0);

        // walk-done in the cycle of the miss response
        pages[PG_ALIAS].present         = 0;
        pages[PG_ALIAS].hold_walk       = 1;
        pages[PG_ALIAS].walk_same_cycle = 1;
        d_issue(t, 64'h5555_6666_7777_8888);
        d_wait_resolved(t, 40);
        pages[PG_ALIAS].hold_walk = 0;
        d_commit_drain_all();
        $display("DEPTH %0d: case miss_reissue done", DEPTH);
    endtask

    // load search in the S2 cycle of an older store
    task automatic t_s2_same_cycle();
        int            s;
        logic   [63:0] x;
        longint        t0;
        reset_all(4);
        pages[PG_B].present = 1;
        x                   = va_at(PG_B, 9, 0);
        d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, x, s);
        @(negedge clk);
        std_pend.push_back(s);
        d_wait_data(s);
        last_sta_cycle = -1;
        @(negedge clk);
        sta_pend.push_back(s);
        while (last_sta_cycle < 0) @(negedge clk);
        t0 = last_sta_cycle;
        // accepted in cycle t0, so S2 is t0 + 2 and the search is placed there
        if (cyc != t0) fail("directed timing lost");
        dir_load[0]       = '{valid: 1, va: x, size: `NB_SZ_DOUBLE, hi: 0, pos: m.tail};
        dir_load_cycle[0] = t0 + 2;
        @(negedge clk);
        if (dir_load[0].valid) fail("search not yet placed");
        @(negedge clk);
        @(negedge clk);
        if (last_cycle[0] != t0 + 3) fail("search result cycle");
        if (last_res_cycle[s] != t0 + 2)
            fail($sformatf("store resolved in cycle %0d, not in S2 %0d", last_res_cycle[s], t0 + 2
                 ));
        d_expect(0, "search in the S2 cycle", 1, 0, m.ent[s].ptr, 0);
        d_commit_drain_all();
        $display("DEPTH %0d: case s2_same_cycle done", DEPTH);
    endtask

    // split store whose second half faults in the L2 cycle of a younger load
    task automatic t_fault_in_l2();
        int            s;
        logic   [63:0] x;
        longint        t0;
        reset_all(4);
        pages[PG_IO].present     = 1;
        pages[PG_PFAULT].present = 1;
        x                        = va_at(PG_IO, 63, 60);
        d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, x, s);
        @(negedge clk);
        std_pend.push_back(s);
        d_wait_data(s);
        last_sta_cycle = -1;
        @(negedge clk);
        sta_pend.push_back(s);
        while (last_sta_cycle < 0) @(negedge clk);
        t0                = last_sta_cycle;
        // second half in S2 at t0 + 3, first half already translated
        dir_load[0]       = '{valid: 1, va: x, size: `NB_SZ_WORD, hi: 0, pos: m.tail};
        dir_load_cycle[0] = t0 + 3;
        repeat (4) @(negedge clk);
        if (last_cycle[0] != t0 + 4) fail("search result cycle");
        if (last_res_cycle[s] != t0 + 3 || !m.ent[s].fault) fail("second half did not fault in S2");
        d_expect(0, "store faulting in L2", 0, 0, 0, 0);
        $display("DEPTH %0d: case fault_in_l2 done", DEPTH);
    endtask

    // youngest older store chosen across groups and across the wrap
    task automatic t_youngest_groups();
        int          idx[$];
        int          e;
        logic [63:0] x;
        logic [63:0] y;
        reset_all(4);
        pages[PG_A].present = 1;
        x                   = va_at(PG_A, 20, 0);
        y                   = va_at(PG_A, 21, 0);

        // move the head close to the end of the queue
        for (int k = 0; k < DEPTH * 3 / 4; k++) begin
            d_alloc(`NB_OP_FENCE_TSO, `NB_SZ_BYTE, x, e);
        end
        d_commit_drain_all();

        // stores to x and y across several groups and the wrap
        for (int k = 0; k < DEPTH * 5 / 8; k++) begin
            d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, (k % 3 == 2) ? y : x, e);
            idx.push_back(e);
            d_issue(e, {32'(k), 32'hc0de_0000 + 32'(k)});
        end
        foreach (idx[k]) d_wait_resolved(idx[k], 200);
        foreach (idx[k]) d_wait_data(idx[k]);

        for (int k = 1; k <= DEPTH * 5 / 8; k++) begin
            int want;
            want = -1;
            for (int j = k - 1; j >= 0; j--) begin
                if (j % 3 != 2) begin
                    want = m.ent[idx[j]].ptr;
                    break;
                end
            end
            d_search(k % 2, x, `NB_SZ_DOUBLE, 0, ptr_add(m.ent[idx[0]].ptr, k));
            if (want < 0) d_expect(k % 2, "youngest across groups", 0, 0, 0, 0);
            else d_expect(k % 2, "youngest across groups", 1, 0, want, 0);
        end
        d_commit_drain_all();

        // nearly full queue, so one group holds the youngest below ld_pos and
        // older stores above it
        idx.delete();
        for (int k = 0; k < DEPTH - 1; k++) begin
            d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, x, e);
            idx.push_back(e);
            d_issue(e, {32'(k), 32'hfeed_0000 + 32'(k)});
        end
        foreach (idx[k]) d_wait_resolved(idx[k], 400);
        foreach (idx[k]) d_wait_data(idx[k]);
        for (int k = DEPTH - 1; k >= DEPTH / 2; k--) begin
            d_search(k % 2, x, `NB_SZ_DOUBLE, 0, ptr_add(m.ent[idx[0]].ptr, k));
            d_expect(k % 2, "youngest in a wrapped group", 1, 0, m.ent[idx[k-1]].ptr, 0);
        end
        d_commit_drain_all();
        $display("DEPTH %0d: case youngest_groups done", DEPTH);
    endtask


    task automatic d_expect_bound(int port, string name, int bound);
        if (last_bound[port] != bound)
            fail($sformatf("%s: srch_bound %0d expected %0d", name, last_bound[port], bound));
    endtask

    // first and later cycles of directed allocation, with FENCE.TSO entries
    // drained until the head sits at the given index
    task automatic d_move_head(int idx);
        int e;
        while (m.head % DEPTH != idx) begin
            d_alloc(`NB_OP_FENCE_TSO, `NB_SZ_BYTE, va_at(PG_A, 0, 0), e);
            d_commit_drain_all();
        end
    endtask

    // issue every store still without an address, then commit and drain
    task automatic d_finish(int idx[$]);
        foreach (idx[k]) begin
            if (!m.ent[idx[k]].sta_done) d_issue(idx[k], {32'(k), 32'h0b0b_0000});
        end
        foreach (idx[k]) d_wait_resolved(idx[k], 200);
        foreach (idx[k]) d_wait_data(idx[k]);
        d_commit_drain_all();
    endtask

    // bound distance with and without forwarding, across the pointer wrap
    task automatic t_bound();
        int          e[$];
        int          k;
        int          pos;
        logic [63:0] x;
        logic [63:0] y;
        logic [63:0] w;
        reset_all(4);
        pages[PG_A].present = 1;
        pages[PG_B].present = 1;
        x                   = va_at(PG_A, 12, 8);
        y                   = va_at(PG_A, 13, 16);
        w                   = va_at(PG_B, 30, 0);

        // older unresolved store behind the forwarding store
        d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, y, k);
        e.push_back(k);
        d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, x, k);
        e.push_back(k);
        d_issue(e[1], 64'h1111_2222_3333_4444);
        d_wait_resolved(e[1], 50);
        d_wait_data(e[1]);
        pos = m.tail;
        d_search(0, x, `NB_SZ_DOUBLE, 0, pos);
        d_expect(0, "forward over an older unresolved store", 1, 0, m.ent[e[1]].ptr, 1);
        d_expect_bound(0, "forward over an older unresolved store", 0);
        d_alloc(`NB_OP_STORE, `NB_SZ_WORD, w, k);
        e.push_back(k);
        d_issue(e[2], 64'h5555_6666_7777_8888);
        d_wait_resolved(e[2], 50);
        pos = m.tail;
        d_search(1, x, `NB_SZ_DOUBLE, 0, pos);
        d_expect(1, "forward, resolved store after it", 1, 0, m.ent[e[1]].ptr, 1);
        d_expect_bound(1, "forward, resolved store after it", 1);

        // no forward: the oldest unresolved store bounds the load
        d_search(0, w + 8, `NB_SZ_WORD, 0, pos);
        d_expect(0, "no overlap", 0, 0, 0, 1);
        d_expect_bound(0, "no overlap", 3);
        d_finish(e);
        e.delete();

        // younger unresolved store between the forwarding store and the load
        if (DEPTH >= 4) begin
            d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, x, k);
            e.push_back(k);
            d_alloc(`NB_OP_STORE, `NB_SZ_WORD, w, k);
            e.push_back(k);
            d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, y, k);
            e.push_back(k);
            d_alloc(`NB_OP_STORE, `NB_SZ_WORD, w + 4, k);
            e.push_back(k);
            d_issue(e[0], 64'h0102_0304_0506_0708);
            d_issue(e[1], 64'h1112_1314_1516_1718);
            d_issue(e[3], 64'h2122_2324_2526_2728);
            d_wait_resolved(e[0], 50);
            d_wait_resolved(e[1], 50);
            d_wait_resolved(e[3], 50);
            d_wait_data(e[0]);
            pos = m.tail;
            d_search(0, x, `NB_SZ_DOUBLE, 0, pos);
            d_expect(0, "forward under a younger unresolved store", 1, 0, m.ent[e[0]].ptr, 1);
            d_expect_bound(0, "forward under a younger unresolved store", 2);
            d_search(1, x, `NB_SZ_WORD, 0, ptr_add(m.ent[e[2]].ptr, 1));
            d_expect(1, "load right behind the unresolved store", 1, 0, m.ent[e[0]].ptr, 1);
            d_expect_bound(1, "load right behind the unresolved store", 1);
            d_finish(e);
            e.delete();
        end

        // Unresolved stores on both sides of the wrap. The oldest sits at or
        // above the load's index, the younger one below it.
        d_move_head(DEPTH - 2);
        for (int j = 0; j < 4 && j < DEPTH; j++) begin
            d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, (j % 2 == 0) ? y : x, k);
            e.push_back(k);
        end
        d_issue(e[1], 64'h3132_3334_3536_3738);
        d_issue(e[3], 64'h4142_4344_4546_4748);
        d_wait_resolved(e[1], 50);
        d_wait_resolved(e[3], 50);
        d_wait_data(e[1]);
        d_wait_data(e[3]);
        pos = m.tail;
        d_search(0, w, `NB_SZ_DOUBLE, 0, pos);
        d_expect(0, "oldest unresolved across the wrap", 0, 0, 0, 1);
        d_expect_bound(0, "oldest unresolved across the wrap", 4);
        d_search(1, x, `NB_SZ_DOUBLE, 0, pos);
        d_expect(1, "forward across the wrap", 1, 0, m.ent[e[3]].ptr, 1);
        d_expect_bound(1, "forward across the wrap", 0);
        d_search(0, x, `NB_SZ_DOUBLE, 0, ptr_add(pos, -1 + 2 * DEPTH));
        d_expect(0, "forward over both unresolved", 1, 0, m.ent[e[1]].ptr, 1);
        d_expect_bound(0, "forward over both unresolved", 1);
        d_issue(e[0], 64'h5152_5354_5556_5758);
        d_wait_resolved(e[0], 50);
        d_search(1, w, `NB_SZ_DOUBLE, 0, pos);
        d_expect(1, "oldest unresolved below the load index", 0, 0, 0, 1);
        d_expect_bound(1, "oldest unresolved below the load index", 2);
        d_finish(e);
        e.delete();

        // several unresolved stores in one group, head in the last group
        if (DEPTH >= 16) begin
            d_move_head(DEPTH - 5);
            for (int j = 0; j < 10; j++) begin
                d_alloc(`NB_OP_STORE, `NB_SZ_WORD, w + 64'(8 * j), k);
                e.push_back(k);
            end
            for (int j = 0; j < 10; j++) begin
                if (j != 2 && j != 3 && j != 7) d_issue(e[j], {32'(j), 32'h0c0c_0000});
            end
            for (int j = 0; j < 10; j++) begin
                if (j != 2 && j != 3 && j != 7) d_wait_resolved(e[j], 100);
            end
            pos = m.tail;
            d_search(0, y, `NB_SZ_DOUBLE, 0, pos);
            d_expect(0, "several unresolved in the last group", 0, 0, 0, 1);
            d_expect_bound(0, "several unresolved in the last group", 8);
            d_issue(e[2], 64'h6162_6364_6566_6768);
            d_issue(e[3], 64'h7172_7374_7576_7778);
            d_wait_resolved(e[2], 50);
            d_wait_resolved(e[3], 50);
            d_search(1, y, `NB_SZ_DOUBLE, 0, pos);
            d_expect(1, "unresolved store after the wrap", 0, 0, 0, 1);
            d_expect_bound(1, "unresolved store after the wrap", 3);
            d_finish(e);
            e.delete();
        end
        $display("DEPTH %0d: case bound done", DEPTH);
    endtask

    // A split store counts as resolved only in the S2 cycle of its last pass
    task automatic t_split_s2();
        int            s;
        int            pos;
        logic   [63:0] x;
        longint        t0;
        reset_all(4);
        pages[PG_A].present = 1;
        x                   = va_at(PG_A, 9, 60);
        d_alloc(`NB_OP_STORE, `NB_SZ_DOUBLE, x, s);
        @(negedge clk);
        std_pend.push_back(s);
        d_wait_data(s);
        last_sta_cycle = -1;
        @(negedge clk);
        sta_pend.push_back(s);
        while (last_sta_cycle < 0) @(negedge clk);
        t0  = last_sta_cycle;
        pos = m.tail;

        // first pass in S2 at t0 + 2, second pass at t0 + 3
        dir_load[0]       = '{valid: 1, va: x + 4, size: `NB_SZ_WORD, hi: 0, pos: pos};
        dir_load_cycle[0] = t0 + 2;
        dir_load[1]       = '{valid: 1, va: x + 4, size: `NB_SZ_WORD, hi: 0, pos: pos};
        dir_load_cycle[1] = t0 + 3;
        repeat (3) @(negedge clk);
        if (last_cycle[0] != t0 + 3) fail("first-pass search result cycle");
        d_expect(0, "search in the first pass of a split store", 0, 0, 0, 1);
        d_expect_bound(0, "search in the first pass of a split store", 1);
        @(negedge clk);
        if (last_cycle[1] != t0 + 4) fail("last-pass search result cycle");
        if (last_res_cycle[s] != t0 + 3)
            fail($sformatf("split store resolved in cycle %0d, not %0d", last_res_cycle[s], t0 + 3
                 ));
        d_expect(1, "search in the last pass of a split store", 0, 1, m.ent[s].ptr, 0);
        d_expect_bound(1, "search in the last pass of a split store", 0);
        d_commit_drain_all();
        $display("DEPTH %0d: case split_s2 done", DEPTH);
    endtask

    // memory writes flagged per drained kind
    task automatic t_drain_kinds();
        int e[$];
        int k;
        int prior[6];
        reset_all(4);
        pages[PG_A].present      = 1;
        pages[PG_B].present      = 1;
        pages[PG_IO].present     = 1;
        pages[PG_PFAULT].present = 1;
        foreach (prior[c]) prior[c] = drain_seen[c];
        for (int c = 0; c < 6; c++) begin
            logic [2:0]  op;
            logic [63:0] va;
            op = (c == 2) ? `NB_OP_SC : (c == 3) ? `NB_OP_AMO : (c == 4) ? `NB_OP_FENCE_TSO :
                `NB_OP_STORE;
            va = (c == 1) ? va_at(PG_IO, 4, 8) : (c == 5) ? va_at(PG_PFAULT, 4, 8) :
                va_at(PG_B, 4 + c, 8);
            d_alloc(op, `NB_SZ_DOUBLE, va, k);
            if (op != `NB_OP_FENCE_TSO) d_issue(k, {32'(c), 32'h0d0d_0000});
            e.push_back(k);
            // one entry at a time, so the queue never holds more than it can
            if (e.size() == DEPTH || c == 5) begin
                foreach (e[j]) d_wait_resolved(e[j], 100);
                foreach (e[j]) d_wait_data(e[j]);
                dir_commit_fault = 1;
                d_commit_drain_all();
                dir_commit_fault = 0;
                e.delete();
            end
        end
        for (int c = 0; c < 6; c++) begin
            if (drain_seen[c] != prior[c] + 1)
                fail($sformatf("drain kind %0d seen %0d times", c, drain_seen[c] - prior[c]));
        end
        $display("DEPTH %0d: case drain_kinds done", DEPTH);
    endtask

    // ========================================================================
    // Random traffic
    // ========================================================================
    task automatic t_random(int cycles, bit mid_reset);
        int n;
        reset_all(3);
        foreach (pages[p]) pages[p].present = $urandom_range(0, 1);
        tlb_evict_on = 1;
        mode         = MODE_RANDOM;
        repeat (cycles) begin
            @(negedge clk);
            if (mid_reset && $urandom_range(0, cycles / 2) == 0) begin
                mode = MODE_IDLE;
                reset_all($urandom_range(1, 4));
                foreach (pages[p]) pages[p].present = $urandom_range(0, 1);
                mode = MODE_RANDOM;
            end
        end
        mode = MODE_QUIESCE;
        alloc_q.delete();
        n = 0;
        while ((m.count() > 0 || sta_pend.size() > 0 || sta_cur >= 0) && n < DRAIN_LIMIT) begin
            @(negedge clk);
            n++;
        end
        if (m.count() > 0) begin
            fail($sformatf("queue did not drain: %0d entries left", m.count()));
            for (int k = 0; k < m.count(); k++) begin
                int i;
                i = ptr_add(m.head, k) % DEPTH;
                $display(
                    "  entry %0d op %0d va %h sta %b res %b data %b fault %b | dut lo_ok %b hi_ok %b split %b park %b%b wake %b%b",
                    i, m.ent[i].op, m.ent[i].va, m.ent[i].sta_done, m.ent[i].resolved,
                    m.ent[i].data_ok, m.ent[i].fault, dut.lo_ok_reg[i], dut.hi_ok_reg[i],
                    dut.split_reg[i], dut.lo_park_reg[i], dut.hi_park_reg[i], dut.lo_wake_reg[i],
                    dut.hi_wake_reg[i]);
            end
            $display("  sta_pend %0d sta_cur %0d std_pend %0d std_cur %0d cmt %0d head %0d",
                     sta_pend.size(), sta_cur, std_pend.size(), std_cur, m.cmt, m.head);
        end
        tlb_evict_on = 0;
        mode         = MODE_IDLE;
        $display("DEPTH %0d: case random%s done", DEPTH, mid_reset ? " with reset" : "");
    endtask

    // ========================================================================
    // Test sequence
    // ========================================================================
    initial begin
        int kinds_unseen;
        kinds_unseen = 0;
        m            = new();
        done         = 1'b0;
        cyc          = 0;
        errors       = 0;
        checks       = 0;
        mode         = MODE_IDLE;
        tlb_evict_on = 0;
        init_pages();
        m_tlb_resp_hit   = 1'b0;
        m_tlb_resp_paddr = '0;
        m_tlb_resp_fault = '0;
        m_tlb_resp_io    = 1'b0;
        s_sta_tag        = '0;
        s_sta_sq_idx     = '0;
        s_sta_base       = '0;
        s_sta_offset     = '0;
        s_std_sq_idx     = '0;
        s_std_data       = '0;
        alloc_ptr        = '0;
        alloc_tag        = '0;
        alloc_op         = '0;
        alloc_size       = '0;
        alloc_ssit       = '0;
        flush_tag        = '0;
        srch_line        = '0;
        srch_mask        = '0;
        srch_off         = '0;
        srch_sq_pos      = '0;

        t_straddle();
        t_split_miss();
        t_miss_reissue();
        t_s2_same_cycle();
        t_fault_in_l2();
        t_youngest_groups();
        t_bound();
        t_split_s2();
        t_drain_kinds();
        t_random(RAND_CYCLES, 0);
        t_random(RAND_CYCLES, 1);

        $display("DEPTH %0d: searches checked %0d: forward %0d, wait %0d, partial split %0d, unresolved %0d, bounded forward %0d",
                 DEPTH, checks, fwd_seen, wait_seen, maybe_seen, unres_seen, bound_seen);
        $display("DEPTH %0d: split stores %0d, faults %0d, DTLB requests %0d", DEPTH, split_seen,
                 fault_seen, tlb_requests);
        $display("DEPTH %0d: drained store %0d, IO store %0d, SC %0d, AMO %0d, FENCE.TSO %0d, faulted %0d",
                 DEPTH, drain_seen[0], drain_seen[1], drain_seen[2], drain_seen[3], drain_seen[4],
                 drain_seen[5]);
        foreach (drain_seen[c]) if (drain_seen[c] == 0) kinds_unseen++;
        if (errors != 0) $fatal(1, "FAIL tb_store_queue: DEPTH %0d, %0d errors", DEPTH, errors);
        if (fwd_seen == 0 || wait_seen == 0 || unres_seen == 0 || split_seen == 0 ||
            fault_seen == 0 || bound_seen == 0 || kinds_unseen != 0)
            $fatal(1, "FAIL tb_store_queue: DEPTH %0d, a case was never reached", DEPTH);
        done = 1'b1;
    end

endmodule
