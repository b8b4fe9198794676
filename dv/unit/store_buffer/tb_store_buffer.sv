// ============================================================================
// tb_store_buffer.sv : store buffer and head-op unit testbench
// ============================================================================
`include "nb_lsu_defs.vh"

module tb_store_buffer;

    // ========================================================================
    // Parameters and types
    // ========================================================================
    localparam int SB_ENTRIES   = 8;
    localparam int LOCK_TIMEOUT = 64;
    localparam int RETRY_COUNT  = 32;
    localparam int MSHR_MAX     = 16;
    localparam int POOL_MAX     = 64;

    typedef bit [`NB_LINE_W-1:0] line_t;
    typedef bit [511:0]          ldata_t;
    typedef bit [63:0]           lmask_t;

    typedef struct {
        bit     io;
        line_t  line;
        lmask_t mask;
        ldata_t data;
        int     bar;
        bit     visible;
    } store_t;

    typedef struct {
        bit [1:0]  kind;
        line_t     line;
        bit [5:0]  off;
        lmask_t    mask;
        bit [63:0] data;
    } drain_t;

    // ========================================================================
    // DUT
    // ========================================================================
    logic                         clk = 1'b0;
    logic                         rst;
    logic                         mode;
    logic                         drn_valid;
    logic                         drn_ready;
    logic [`NB_LINE_W-1:0]        drn_line;
    logic [`NB_LINE_OFF_W-1:0]    drn_off;
    logic [`NB_LINE_BYTES-1:0]    drn_mask;
    logic [`NB_XLEN-1:0]          drn_data;
    logic [`NB_DRN_W-1:0]         drn_kind;
    logic                         m_wr_req_valid;
    logic [`NB_LINE_W-1:0]        m_wr_req_line;
    logic [511:0]                 m_wr_req_data;
    logic [63:0]                  m_wr_req_mask;
    logic                         m_wr_req_ordered;
    logic                         m_wr_req_unlock;
    logic                         m_wr_req_uncached;
    logic                         m_wr_resp_valid;
    logic [1:0]                   m_wr_resp_code;
    logic [`NB_MSHR_W-1:0]        m_wr_resp_mshr;
    logic                         ev_inv_valid;
    logic [`NB_LINE_W-1:0]        ev_inv_line;
    logic                         ev_fill_valid;
    logic [`NB_MSHR_W-1:0]        ev_fill_mshr;
    logic [1:0]                   lds_valid;
    logic [2*`NB_LINE_W-1:0]      lds_line;
    logic [5:0]                   lds_dw;
    logic [255:0]                 lds_data;
    logic [31:0]                  lds_mask;
    logic                         rps_valid;
    logic [`NB_LINE_W-1:0]        rps_line;
    logic [2:0]                   rps_dw;
    logic [127:0]                 rps_data;
    logic [15:0]                  rps_mask;
    logic [`NB_TAG_W-1:0]         head_tag;
    logic                         lq_hd_valid;
    logic [`NB_TAG_W-1:0]         lq_hd_tag;
    logic [`NB_OP_W-1:0]          lq_hd_op;
    logic [`NB_FUNC_W-1:0]        lq_hd_func;
    logic [`NB_SIZE_W-1:0]        lq_hd_size;
    logic                         lq_hd_signed;
    logic [`NB_PA_W-1:0]          lq_hd_pa;
    logic                         lq_hd_io;
    logic                         lq_hd_wait;
    logic                         lq_hd_fault;
    logic                         sq_cm_valid;
    logic [`NB_OP_W-1:0]          sq_cm_op;
    logic [`NB_PA_W-1:0]          sq_cm_pa;
    logic [`NB_SIZE_W-1:0]        sq_cm_size;
    logic [`NB_XLEN-1:0]          sq_cm_data;
    logic                         sq_cm_resolved;
    logic                         sq_cm_data_ok;
    logic                         sq_cm_fault;
    logic                         sq_cm_io;
    logic                         sq_drained;
    logic                         hop_done;
    logic                         hop_rd_valid;
    logic                         hop_rd_ready;
    logic [`NB_PA_W-1:0]          hop_rd_addr;
    logic [`NB_RKIND_W-1:0]       hop_rd_kind;
    logic                         hop_rd_mshr_valid;
    logic [`NB_MSHR_W-1:0]        hop_rd_mshr;
    logic                         hop_resp_valid;
    logic [`NB_RESP_W-1:0]        hop_resp_code;
    logic [`NB_MSHR_W-1:0]        hop_resp_mshr;
    logic [127:0]                 hop_resp_data;
    logic                         hop_late_valid;
    logic [`NB_TAG_W-1:0]         hop_late_tag;
    logic [`NB_XLEN-1:0]          hop_late_data;
    logic                         empty;
    logic                         cnt_sb_full;

    always #5 clk = ~clk;

    nb_lsu_store_buffer #(
        .SB_ENTRIES   (SB_ENTRIES),
        .LOCK_TIMEOUT (LOCK_TIMEOUT),
        .RETRY_COUNT  (RETRY_COUNT)
    ) dut (
        .clk               (clk),
        .rst               (rst),
        .mode              (mode),
        .drn_valid         (drn_valid),
        .drn_ready         (drn_ready),
        .drn_line          (drn_line),
        .drn_off           (drn_off),
        .drn_mask          (drn_mask),
        .drn_data          (drn_data),
        .drn_kind          (drn_kind),
        .m_wr_req_valid    (m_wr_req_valid),
        .m_wr_req_line     (m_wr_req_line),
        .m_wr_req_data     (m_wr_req_data),
        .m_wr_req_mask     (m_wr_req_mask),
        .m_wr_req_ordered  (m_wr_req_ordered),
        .m_wr_req_unlock   (m_wr_req_unlock),
        .m_wr_req_uncached (m_wr_req_uncached),
        .m_wr_resp_valid   (m_wr_resp_valid),
        .m_wr_resp_code    (m_wr_resp_code),
        .m_wr_resp_mshr    (m_wr_resp_mshr),
        .ev_inv_valid      (ev_inv_valid),
        .ev_inv_line       (ev_inv_line),
        .ev_fill_valid     (ev_fill_valid),
        .ev_fill_mshr      (ev_fill_mshr),
        .lds_valid         (lds_valid),
        .lds_line          (lds_line),
        .lds_dw            (lds_dw),
        .lds_data          (lds_data),
        .lds_mask          (lds_mask),
        .rps_valid         (rps_valid),
        .rps_line          (rps_line),
        .rps_dw            (rps_dw),
        .rps_data          (rps_data),
        .rps_mask          (rps_mask),
        .head_tag          (head_tag),
        .lq_hd_valid       (lq_hd_valid),
        .lq_hd_tag         (lq_hd_tag),
        .lq_hd_op          (lq_hd_op),
        .lq_hd_func        (lq_hd_func),
        .lq_hd_size        (lq_hd_size),
        .lq_hd_signed      (lq_hd_signed),
        .lq_hd_aq          (1'b0),
        .lq_hd_rl          (1'b0),
        .lq_hd_pa          (lq_hd_pa),
        .lq_hd_io          (lq_hd_io),
        .lq_hd_wait        (lq_hd_wait),
        .lq_hd_fault       (lq_hd_fault),
        .sq_cm_valid       (sq_cm_valid),
        .sq_cm_op          (sq_cm_op),
        .sq_cm_pa          (sq_cm_pa),
        .sq_cm_size        (sq_cm_size),
        .sq_cm_data        (sq_cm_data),
        .sq_cm_resolved    (sq_cm_resolved),
        .sq_cm_data_ok     (sq_cm_data_ok),
        .sq_cm_fault       (sq_cm_fault),
        .sq_cm_io          (sq_cm_io),
        .sq_drained        (sq_drained),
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
        .empty             (empty),
        .cnt_sb_full       (cnt_sb_full)
    );

    // ========================================================================
    // Knobs
    // ========================================================================
    int     p_drain;        // percent of cycles a new drain item is offered
    int     p_resident;     // percent of new lines that start resident
    int     p_evict;        // percent of cycles with an eviction
    int     p_search;       // percent of cycles per search port
    int     p_rd_ready;     // percent of cycles the replay port is free
    int     p_rd_retry;     // percent of reads answered retry
    int     p_io_hit;       // percent of uncached reads answered at once
    int     p_unc_busy;     // percent of uncached writes refused busy
    int     fill_min;
    int     fill_max;
    int     nmshr;
    int     p_steal;        // percent of cycles another requester takes an MSHR
    bit     check_order;

    // ========================================================================
    // Model state
    // ========================================================================
    longint cyc;
    int     errors;
    bit     debug;

    // memories: L1D image, program-order image and visible image
    ldata_t mem       [line_t];
    ldata_t ref_mem   [line_t];
    ldata_t vis_mem   [line_t];
    ldata_t gen_mem   [line_t];
    ldata_t iomem     [line_t];
    ldata_t ref_iomem [line_t];
    bit     resident  [line_t];

    line_t  pool      [POOL_MAX];
    int     pool_n;
    line_t  io_pool   [4];

    // accepted stores in program order
    store_t st [$];
    int     vis_k;
    int     min_invis;
    int     line_pos  [line_t];
    int     last_bar;
    int     last_io;
    int     io_ptr;

    // drain driver
    drain_t drn_q [$];
    drain_t drn_cur;
    bit     drn_cur_valid;
    longint accepted;
    int     code_count [4];
    longint full_cycles;

    // MSHRs
    bit        mshr_busy   [MSHR_MAX];
    bit        mshr_unc    [MSHR_MAX];
    bit        mshr_filled [MSHR_MAX];
    line_t     mshr_line   [MSHR_MAX];
    longint    mshr_fill   [MSHR_MAX];
    bit [47:0] mshr_addr   [MSHR_MAX];
    bit [127:0] mshr_data  [MSHR_MAX];

    // ordered-write refusal
    bit     refuse_on;
    line_t  refuse_line;

    // lock
    bit     lock_valid;
    line_t  lock_line;
    longint lock_since;

    // response pipelines, indexed by cycle modulo 4
    bit        wr_rv [4];
    bit [1:0]  wr_rc [4];
    bit [3:0]  wr_rm [4];
    bit        rd_rv [4];
    bit [1:0]  rd_rc [4];
    bit [3:0]  rd_rm [4];
    bit [127:0] rd_rd [4];

    // write log for L1D snapshots
    longint wlog_cyc  [$];
    line_t  wlog_line [$];
    ldata_t wlog_old  [$];
    bit     wlog_head [$];

    // pending searches from the previous cycle
    bit        sp_valid [3];
    line_t     sp_line  [3];
    bit [2:0]  sp_dw    [3];
    bit [7:0]  sp_ref   [3][16];
    bit [7:0]  sp_l1d   [3][16];
    bit        sp_dc    [3][16];
    longint    search_hits;

    // head-op driver values
    bit        t_hd_valid;
    bit [7:0]  t_hd_tag;
    bit [2:0]  t_hd_op;
    bit [7:0]  t_hd_func;
    bit [1:0]  t_hd_size;
    bit        t_hd_signed;
    bit [47:0] t_hd_pa;
    bit        t_hd_io;
    bit        t_hd_wait;
    bit        t_hd_fault;
    bit        t_cm_valid;
    bit [2:0]  t_cm_op;
    bit [47:0] t_cm_pa;
    bit [63:0] t_cm_data;
    bit        t_cm_resolved;
    bit        t_cm_data_ok;
    bit        t_cm_fault;
    bit [7:0]  t_head_tag;
    longint    sq_release;
    bit        t_rst;
    bit        t_mode;

    // head-op observations
    int        done_count;
    int        late_count;
    bit [7:0]  late_tag;
    bit [63:0] late_data;
    int        device_reads;
    int        unlock_writes;
    int        head_writes;
    longint    last_unlock_cyc;
    longint    lock_grant_cyc;
    bit [63:0] locked_value;

    // ========================================================================
    // Utility functions
    // ========================================================================
    function automatic void fail(string msg);
        $error("cycle %0d: %s", cyc, msg);
        errors++;
    endfunction

    function automatic ldata_t rand_line();
        /* verilator no_inline_task */
        ldata_t v;
        for (int i = 0; i < 16; i++) begin
            v[32*i+:32] = $urandom;
        end
        return v;
    endfunction

    function automatic void touch(line_t l);
        if (!mem.exists(l)) begin
            ldata_t v = rand_line();
            mem[l]      = v;
            ref_mem[l]  = v;
            vis_mem[l]  = v;
            gen_mem[l]  = v;
            line_pos[l] = 0;
            resident[l] = ($urandom_range(99) < p_resident);
        end
    endfunction

    function automatic void touch_io(line_t l);
        if (!iomem.exists(l)) begin
            ldata_t v = rand_line();
            iomem[l]     = v;
            ref_iomem[l] = v;
        end
    endfunction

    function automatic ldata_t apply(ldata_t base, ldata_t data, lmask_t mask);
        /* verilator no_inline_task */
        ldata_t r = base;
        for (int j = 0; j < 64; j++) begin
            if (mask[j]) r[8*j+:8] = data[8*j+:8];
        end
        return r;
    endfunction

    // store bytes placed on the line, byte j from data byte (j - off) mod 8
    function automatic ldata_t place(bit [63:0] data, bit [5:0] off);
        /* verilator no_inline_task */
        ldata_t r;
        for (int j = 0; j < 64; j++) begin
            bit [2:0] lane = j[2:0] - off[2:0];
            r[8*j+:8] = data[8*lane+:8];
        end
        return r;
    endfunction

    function automatic bit [127:0] window(ldata_t l, bit [5:0] start);
        /* verilator no_inline_task */
        bit [127:0] w;
        for (int k = 0; k < 16; k++) begin
            int j = start + k;
            w[8*k+:8] = (j < 64) ? l[8*j+:8] : 8'($urandom);
        end
        return w;
    endfunction

    function automatic ldata_t l1d_snapshot(line_t l, longint thr);
        ldata_t v = mem[l];
        for (int i = wlog_cyc.size() - 1; i >= 0; i--) begin
            if (wlog_cyc[i] >= thr && wlog_line[i] == l) v = wlog_old[i];
        end
        return v;
    endfunction

    function automatic int free_mshr();
        for (int i = 0; i < nmshr; i++) begin
            if (!mshr_busy[i]) return i;
        end
        return -1;
    endfunction

    function automatic int mshr_of(line_t l);
        for (int i = 0; i < nmshr; i++) begin
            if (mshr_busy[i] && !mshr_unc[i] && mshr_line[i] == l) return i;
        end
        return -1;
    endfunction

    function automatic longint fill_time();
        return cyc + 2 + $urandom_range(fill_max, fill_min);
    endfunction

    // ========================================================================
    // Reference ordering of performed writes
    // ========================================================================
    function automatic void advance_min_invis();
        while (min_invis < st.size() && st[min_invis].visible) min_invis++;
    endfunction

    function automatic void check_line_write(line_t l);
        ldata_t tmp;
        int     best;
        ldata_t best_img;
        int     start;

        if (!check_order) return;
        if (mode == `NB_MODE_TSO) begin
            tmp  = vis_mem[l];
            best = (mem[l] == tmp) ? vis_k : -1;
            best_img = tmp;
            for (int j = vis_k; j < st.size() && !st[j].io && st[j].line == l; j++) begin
                tmp = apply(tmp, st[j].data, st[j].mask);
                if (mem[l] == tmp) begin
                    best     = j + 1;
                    best_img = tmp;
                end
            end
            if (best < 0) begin
                fail($sformatf("TSO line write to %h is not the next stores in program order", l));
                return;
            end
            for (int j = vis_k; j < best; j++) st[j].visible = 1'b1;
            vis_k      = best;
            vis_mem[l] = best_img;
            advance_min_invis();
        end else begin
            int last;
            tmp   = vis_mem[l];
            best  = (mem[l] == tmp) ? line_pos[l] - 1 : -2;
            best_img = tmp;
            start = (line_pos[l] > min_invis) ? line_pos[l] : min_invis;
            for (int j = start; j < st.size(); j++) begin
                if (!st[j].io && st[j].line == l && !st[j].visible) begin
                    tmp = apply(tmp, st[j].data, st[j].mask);
                    if (mem[l] == tmp) begin
                        best     = j;
                        best_img = tmp;
                    end
                end
            end
            if (best == -2) begin
                fail($sformatf("RVWMO line write to %h breaks same-line order", l));
                return;
            end
            last = -1;
            for (int j = start; j <= best; j++) begin
                if (!st[j].io && st[j].line == l && !st[j].visible) begin
                    st[j].visible = 1'b1;
                    last = j;
                end
            end
            if (best + 1 > line_pos[l]) line_pos[l] = best + 1;
            vis_mem[l] = best_img;
            advance_min_invis();
            if (last >= 0) begin
                for (int j = start; j <= best; j++) begin
                    if (!st[j].io && st[j].line == l && st[j].visible && min_invis < st[j].bar) begin
                        fail($sformatf("store %0d visible before store %0d older than its barrier", j, min_invis));
                        break;
                    end
                end
            end
        end
    endfunction

    function automatic void check_io_write(line_t l, lmask_t mask, ldata_t data);
        if (!check_order) return;
        while (io_ptr < st.size() && !st[io_ptr].io) io_ptr++;
        if (io_ptr >= st.size()) begin
            fail("IO write with no IO store outstanding");
            return;
        end
        if (st[io_ptr].line != l || st[io_ptr].mask != mask ||
            apply(512'd0, data, mask) != apply(512'd0, st[io_ptr].data, mask)) begin
            fail($sformatf("IO write to %h does not match IO store %0d", l, io_ptr));
        end
        if (min_invis != io_ptr) begin
            fail($sformatf("IO store %0d performed before store %0d", io_ptr, min_invis));
        end
        st[io_ptr].visible = 1'b1;
        if (mode == `NB_MODE_TSO) vis_k = io_ptr + 1;
        io_ptr++;
        advance_min_invis();
    endfunction

    // ========================================================================
    // L1D line-write port model
    // ========================================================================
    function automatic void l1d_write();
        bit [1:0] code = `NB_WRESP_DONE;
        bit [3:0] id   = 4'd0;
        line_t    l    = m_wr_req_line;
        int       slot = int'((cyc + 2) % 4);

        if (m_wr_req_unlock) begin
            head_writes++;
            if (!lock_valid || lock_line != l) begin
                fail($sformatf("unlock write to %h, which is not locked", l));
            end
            touch(l);
            wlog_cyc.push_back(cyc);
            wlog_line.push_back(l);
            wlog_old.push_back(mem[l]);
            wlog_head.push_back(1'b1);
            mem[l] = apply(mem[l], m_wr_req_data, m_wr_req_mask);
            ref_mem[l] = apply(ref_mem[l], m_wr_req_data, m_wr_req_mask);
            vis_mem[l] = apply(vis_mem[l], m_wr_req_data, m_wr_req_mask);
            lock_valid = 1'b0;
            if (m_wr_req_mask == 64'd0) begin
                unlock_writes++;
                last_unlock_cyc = cyc;
            end
        end else if (m_wr_req_uncached) begin
            if ($urandom_range(99) < p_unc_busy) begin
                code = `NB_WRESP_BUSY;
            end else begin
                touch_io(l);
                iomem[l] = apply(iomem[l], m_wr_req_data, m_wr_req_mask);
                check_io_write(l, m_wr_req_mask, m_wr_req_data);
            end
        end else begin
            touch(l);
            if (m_wr_req_ordered != (mode == `NB_MODE_TSO)) begin
                fail("store line write with the wrong ordered flag for the mode");
            end
            if (m_wr_req_ordered && refuse_on && l != refuse_line) begin
                code = `NB_WRESP_ORDER;
            end else begin
                int m;
                if (m_wr_req_ordered && refuse_on) refuse_on = 1'b0;
                if (resident[l] || (lock_valid && lock_line == l)) begin
                    code = `NB_WRESP_DONE;
                end else if ((m = mshr_of(l)) >= 0) begin
                    code = `NB_WRESP_MISS;
                    id   = m[3:0];
                    if (mshr_fill[m] <= cyc + 2) mshr_fill[m] = cyc + 3;
                end else if ((m = free_mshr()) >= 0) begin
                    code           = `NB_WRESP_MISS;
                    id             = m[3:0];
                    mshr_busy[m]   = 1'b1;
                    mshr_unc[m]    = 1'b0;
                    mshr_line[m]   = l;
                    mshr_fill[m]   = fill_time();
                end else begin
                    code = `NB_WRESP_BUSY;
                end
                if (code != `NB_WRESP_DONE && m_wr_req_ordered) begin
                    refuse_on   = 1'b1;
                    refuse_line = l;
                end
            end
            if (code == `NB_WRESP_DONE) begin
                wlog_cyc.push_back(cyc);
                wlog_line.push_back(l);
                wlog_old.push_back(mem[l]);
                wlog_head.push_back(1'b0);
                mem[l] = apply(mem[l], m_wr_req_data, m_wr_req_mask);
                check_line_write(l);
            end
        end
        while (wlog_cyc.size() > 16) begin
            void'(wlog_cyc.pop_front());
            void'(wlog_line.pop_front());
            void'(wlog_old.pop_front());
            void'(wlog_head.pop_front());
        end
        wr_rv[slot] = 1'b1;
        wr_rc[slot] = code;
        wr_rm[slot] = id;
        code_count[code]++;
    endfunction

    // ========================================================================
    // L1D replay read port model (head ops)
    // ========================================================================
    function automatic void l1d_read();
        line_t      l    = hop_rd_addr[47:6];
        int         slot = int'((cyc + 2) % 4);
        bit [1:0]   code = `NB_RESP_RETRY;
        bit [3:0]   id   = 4'd0;
        bit [127:0] data = {4{32'($urandom)}};
        int         m;

        case (hop_rd_kind)
            `NB_RKIND_LOCKED: begin
                touch(l);
                if (lock_valid) fail("locked read while a lock is held");
                if (hop_rd_mshr_valid) fail("locked read names an MSHR to collect");
                if ($urandom_range(99) < p_rd_retry) begin
                    code = `NB_RESP_RETRY;
                end else if (resident[l]) begin
                    code           = `NB_RESP_HIT;
                    data           = window(mem[l], {hop_rd_addr[5:3], 3'b000});
                    lock_valid     = 1'b1;
                    lock_line      = l;
                    lock_since     = cyc;
                    lock_grant_cyc = cyc + 2;
                    locked_value   = mem_value(hop_rd_addr, 1'b0);
                end else if ((m = mshr_of(l)) >= 0) begin
                    code = `NB_RESP_MISS;
                    id   = m[3:0];
                    if (mshr_fill[m] <= cyc + 2) mshr_fill[m] = cyc + 3;
                end else if ((m = free_mshr()) >= 0) begin
                    code         = `NB_RESP_MISS;
                    id           = m[3:0];
                    mshr_busy[m] = 1'b1;
                    mshr_unc[m]  = 1'b0;
                    mshr_line[m] = l;
                    mshr_fill[m] = fill_time();
                end
            end
            `NB_RKIND_UNCACHED: begin
                touch_io(l);
                if (hop_rd_mshr_valid) begin
                    m = hop_rd_mshr;
                    if (!mshr_busy[m] || !mshr_unc[m] || !mshr_filled[m] || mshr_addr[m] != hop_rd_addr) begin
                        fail("uncached collect names no filled MSHR of this address");
                    end else begin
                        code         = `NB_RESP_HIT;
                        data         = mshr_data[m];
                        mshr_busy[m] = 1'b0;
                    end
                end else if ($urandom_range(99) < p_rd_retry) begin
                    code = `NB_RESP_RETRY;
                end else if ($urandom_range(99) < p_io_hit) begin
                    code = `NB_RESP_HIT;
                    data = window(iomem[l], {hop_rd_addr[5:3], 3'b000});
                    device_reads++;
                end else if ((m = free_mshr()) >= 0) begin
                    code           = `NB_RESP_MISS;
                    id             = m[3:0];
                    mshr_busy[m]   = 1'b1;
                    mshr_unc[m]    = 1'b1;
                    mshr_filled[m] = 1'b0;
                    mshr_addr[m]   = hop_rd_addr;
                    mshr_line[m]   = l;
                    mshr_data[m]   = window(iomem[l], {hop_rd_addr[5:3], 3'b000});
                    mshr_fill[m]   = fill_time();
                    device_reads++;
                end
            end
            default: fail("head read of an unexpected kind");
        endcase
        rd_rv[slot] = 1'b1;
        rd_rc[slot] = code;
        rd_rm[slot] = id;
        rd_rd[slot] = data;
    endfunction

    // ========================================================================
    // Drive, at the falling edge
    // ========================================================================
    task automatic drive();
        int slot = int'(cyc % 4);

        // responses due
        m_wr_resp_valid = wr_rv[slot];
        m_wr_resp_code  = wr_rv[slot] ? wr_rc[slot] : 2'($urandom);
        m_wr_resp_mshr  = wr_rv[slot] ? wr_rm[slot] : 4'($urandom);
        wr_rv[slot]     = 1'b0;
        hop_resp_valid  = rd_rv[slot];
        hop_resp_code   = rd_rv[slot] ? rd_rc[slot] : 2'($urandom);
        hop_resp_mshr   = rd_rm[slot];
        hop_resp_data   = rd_rd[slot];
        rd_rv[slot]     = 1'b0;

        // one fill per cycle
        ev_fill_valid = 1'b0;
        ev_fill_mshr  = 4'($urandom);
        for (int i = 0; i < nmshr; i++) begin
            if (mshr_busy[i] && !(mshr_unc[i] && mshr_filled[i]) && mshr_fill[i] <= cyc) begin
                ev_fill_valid = 1'b1;
                ev_fill_mshr  = i[3:0];
                if (mshr_unc[i]) begin
                    mshr_filled[i] = 1'b1;
                end else begin
                    resident[mshr_line[i]] = 1'b1;
                    mshr_busy[i]           = 1'b0;
                end
                break;
            end
        end

        // misses of other requesters hold MSHRs too
        if (pool_n > 0 && $urandom_range(99) < p_steal) begin
            int    m = free_mshr();
            line_t l = pool[$urandom_range(pool_n - 1)];
            if (m >= 0 && resident.exists(l) && !resident[l] && mshr_of(l) < 0) begin
                mshr_busy[m] = 1'b1;
                mshr_unc[m]  = 1'b0;
                mshr_line[m] = l;
                mshr_fill[m] = fill_time();
            end
        end

        // evictions of unlocked resident lines
        ev_inv_valid = 1'b0;
        ev_inv_line  = {`NB_LINE_W{1'b0}};
        if (pool_n > 0 && $urandom_range(99) < p_evict) begin
            line_t l = pool[$urandom_range(pool_n - 1)];
            if (resident.exists(l) && resident[l] && !(lock_valid && lock_line == l)) begin
                resident[l]  = 1'b0;
                ev_inv_valid = 1'b1;
                ev_inv_line  = l;
            end
        end

        // drain offer
        if (!drn_cur_valid && drn_q.size() > 0 && $urandom_range(99) < p_drain) begin
            drn_cur       = drn_q.pop_front();
            drn_cur_valid = 1'b1;
        end
        drn_valid = drn_cur_valid;
        drn_kind  = drn_cur_valid ? drn_cur.kind : 2'($urandom);
        drn_line  = drn_cur_valid ? drn_cur.line : {`NB_LINE_W{1'b0}};
        drn_off   = drn_cur.off;
        drn_mask  = drn_cur.mask;
        drn_data  = drn_cur.data;

        // searches
        for (int p = 0; p < 2; p++) begin
            lds_valid[p] = (pool_n > 0) && ($urandom_range(99) < p_search);
            lds_line[p*`NB_LINE_W+:`NB_LINE_W] = (pool_n > 0) ? pool[$urandom_range(pool_n - 1)] : '0;
            lds_dw[p*3+:3] = 3'($urandom);
        end
        rps_valid = (pool_n > 0) && ($urandom_range(99) < p_search);
        rps_line  = (pool_n > 0) ? pool[$urandom_range(pool_n - 1)] : '0;
        rps_dw    = 3'($urandom);

        // reset, mode and head entries
        rst            = t_rst;
        mode           = t_mode;
        head_tag       = t_head_tag;
        lq_hd_valid    = t_hd_valid;
        lq_hd_tag      = t_hd_tag;
        lq_hd_op       = t_hd_op;
        lq_hd_func     = t_hd_func;
        lq_hd_size     = t_hd_size;
        lq_hd_signed   = t_hd_signed;
        lq_hd_pa       = t_hd_pa;
        lq_hd_io       = t_hd_io;
        lq_hd_wait     = t_hd_wait;
        lq_hd_fault    = t_hd_fault;
        sq_cm_valid    = t_cm_valid;
        sq_cm_op       = t_cm_op;
        sq_cm_pa       = t_cm_pa;
        sq_cm_size     = t_hd_size;
        sq_cm_data     = t_cm_data;
        sq_cm_resolved = t_cm_resolved;
        sq_cm_data_ok  = t_cm_data_ok;
        sq_cm_fault    = t_cm_fault;
        sq_cm_io       = 1'b0;
        sq_drained     = !drn_cur_valid && drn_q.size() == 0 && cyc >= sq_release;
        hop_rd_ready   = ($urandom_range(99) < p_rd_ready);
    endtask

    // ========================================================================
    // Sample, after the inputs settle
    // ========================================================================
    task automatic sample();
        // search results of the previous cycle
        for (int p = 0; p < 3; p++) begin
            if (sp_valid[p]) begin
                for (int k = 0; k < 16; k++) begin
                    bit       m = (p < 2) ? lds_mask[16*p+k] : rps_mask[k];
                    bit [7:0] d = (p < 2) ? lds_data[128*p+8*k+:8] : rps_data[8*k+:8];
                    int       j = 8 * sp_dw[p] + k;
                    if (j >= 64) begin
                        if (m) fail($sformatf("search port %0d byte %0d past the line has its mask set", p, k));
                    end else if (!sp_dc[p][k]) begin
                        bit [7:0] got = m ? d : sp_l1d[p][k];
                        if (m) search_hits++;
                        if (got != sp_ref[p][k]) begin
                            fail($sformatf("search port %0d line %h byte %0d: got %h (sb %0b) expected %h",
                                           p, sp_line[p], j, got, m, sp_ref[p][k]));
                        end
                    end
                end
            end
            sp_valid[p] = 1'b0;
        end

        // snapshots for this cycle's searches
        for (int p = 0; p < 3; p++) begin
            bit    v  = (p < 2) ? lds_valid[p] : rps_valid;
            line_t l  = (p < 2) ? lds_line[p*`NB_LINE_W+:`NB_LINE_W] : rps_line;
            bit [2:0] dw = (p < 2) ? lds_dw[p*3+:3] : rps_dw;
            if (v && !rst) begin
                ldata_t snap;
                touch(l);
                // a load read in L1 misses writes answered after L1 - 1, a replay read after its own cycle - 1
                snap        = l1d_snapshot(l, (p < 2) ? cyc - 3 : cyc - 2);
                sp_valid[p] = 1'b1;
                sp_line[p]  = l;
                sp_dw[p]    = dw;
                for (int k = 0; k < 16; k++) begin
                    int j = 8 * dw + k;
                    sp_ref[p][k] = (j < 64) ? ref_mem[l][8*j+:8] : 8'h00;
                    sp_l1d[p][k] = (j < 64) ? snap[8*j+:8] : 8'h00;
                    sp_dc[p][k]  = 1'b0;
                end
                // an SC or AMO write is checked only once it is acknowledged, because
                // no younger load may use the line before the op completes
                for (int i = 0; i < wlog_cyc.size(); i++) begin
                    if (wlog_head[i] && wlog_line[i] == l && wlog_cyc[i] >= cyc - 3) begin
                        for (int k = 0; k < 16; k++) sp_dc[p][k] = 1'b1;
                    end
                end
            end
        end

        if (debug && !rst && drn_valid && drn_ready) begin
            $display("%0d accept kind %0d line %h mask %h idx %0d", cyc, drn_cur.kind, drn_cur.line, drn_cur.mask, st.size());
        end
        if (debug && !rst && m_wr_req_valid) begin
            $display("%0d write line %h mask %h unc %0b", cyc, m_wr_req_line, m_wr_req_mask, m_wr_req_uncached);
        end
        if (debug && !rst && m_wr_resp_valid) $display("%0d resp %0d", cyc, m_wr_resp_code);

        // drain handshake
        if (!rst && drn_valid && !drn_ready) full_cycles++;
        if (!rst && drn_valid && drn_ready) begin
            ldata_t placed = place(drn_cur.data, drn_cur.off);
            accepted++;
            case (drn_cur.kind)
                `NB_DRN_STORE: begin
                    store_t s;
                    touch(drn_cur.line);
                    ref_mem[drn_cur.line] = apply(ref_mem[drn_cur.line], placed, drn_cur.mask);
                    s.io      = 1'b0;
                    s.line    = drn_cur.line;
                    s.mask    = drn_cur.mask;
                    s.data    = placed;
                    s.bar     = (last_bar > last_io + 1) ? last_bar : last_io + 1;
                    s.visible = 1'b0;
                    st.push_back(s);
                    for (int p = 0; p < 3; p++) begin
                        if (sp_valid[p] && sp_line[p] == drn_cur.line) begin
                            for (int k = 0; k < 16; k++) begin
                                int j = 8 * sp_dw[p] + k;
                                if (j < 64 && drn_cur.mask[j]) sp_dc[p][k] = 1'b1;
                            end
                        end
                    end
                end
                `NB_DRN_IO: begin
                    store_t s;
                    touch_io(drn_cur.line);
                    ref_iomem[drn_cur.line] = apply(ref_iomem[drn_cur.line], placed, drn_cur.mask);
                    s.io      = 1'b1;
                    s.line    = drn_cur.line;
                    s.mask    = drn_cur.mask;
                    s.data    = placed;
                    s.bar     = st.size();
                    s.visible = 1'b0;
                    last_io   = st.size();
                    st.push_back(s);
                end
                `NB_DRN_BARRIER: begin
                    if (mode == `NB_MODE_RVWMO) last_bar = st.size();
                end
                default: ;
            endcase
            drn_cur_valid = 1'b0;
        end

        // line writes and head reads
        if (!rst && m_wr_req_valid) l1d_write();
        if (!rst && hop_rd_valid && hop_rd_ready) l1d_read();

        // head-op results
        if (!rst && hop_done) done_count++;
        if (!rst && hop_late_valid) begin
            late_count++;
            late_tag  = hop_late_tag;
            late_data = hop_late_data;
        end
        if (!rst && cnt_sb_full != (drn_valid && !drn_ready)) fail("cnt_sb_full disagrees with the drain handshake");
    endtask

    // one process drives and samples every cycle; tests wait on it
    event cycle_done;

    always @(negedge clk) begin
        cyc++;
        drive();
        #1;
        sample();
        ->cycle_done;
    end

    task automatic step();
        @(cycle_done);
    endtask

    task automatic steps(int n);
        repeat (n) step();
    endtask

    // ========================================================================
    // Set-up
    // ========================================================================
    task automatic defaults();
        p_drain     = 70;
        p_resident  = 60;
        p_evict     = 2;
        p_search    = 50;
        p_rd_ready  = 80;
        p_rd_retry  = 10;
        p_io_hit    = 50;
        p_unc_busy  = 5;
        fill_min    = 1;
        fill_max    = 20;
        nmshr       = 4;
        p_steal     = 2;
        check_order = 1'b1;
    endtask

    task automatic clear_model();
        mem.delete();
        ref_mem.delete();
        vis_mem.delete();
        gen_mem.delete();
        iomem.delete();
        ref_iomem.delete();
        resident.delete();
        line_pos.delete();
        st.delete();
        drn_q.delete();
        wlog_cyc.delete();
        wlog_line.delete();
        wlog_old.delete();
        wlog_head.delete();
        vis_k         = 0;
        min_invis     = 0;
        last_bar      = 0;
        last_io       = -1;
        io_ptr        = 0;
        drn_cur_valid = 1'b0;
        drn_cur       = '{default: '0};
        accepted      = 0;
        full_cycles   = 0;
        refuse_on     = 1'b0;
        lock_valid    = 1'b0;
        search_hits   = 0;
        for (int i = 0; i < 4; i++) code_count[i] = 0;
        for (int i = 0; i < MSHR_MAX; i++) begin
            mshr_busy[i]   = 1'b0;
            mshr_filled[i] = 1'b0;
            mshr_unc[i]    = 1'b0;
        end
        for (int i = 0; i < 4; i++) begin
            wr_rv[i] = 1'b0;
            rd_rv[i] = 1'b0;
        end
        for (int p = 0; p < 3; p++) sp_valid[p] = 1'b0;
        t_hd_valid    = 1'b0;
        t_hd_tag      = 8'd0;
        t_hd_op       = `NB_OP_LOAD;
        t_hd_func     = 8'd0;
        t_hd_size     = `NB_SZ_DOUBLE;
        t_hd_signed   = 1'b0;
        t_hd_pa       = 48'd0;
        t_hd_io       = 1'b0;
        t_hd_wait     = 1'b0;
        t_hd_fault    = 1'b0;
        t_cm_valid    = 1'b0;
        t_cm_op       = `NB_OP_STORE;
        t_cm_pa       = 48'd0;
        t_cm_data     = 64'd0;
        t_cm_resolved = 1'b0;
        t_cm_data_ok  = 1'b0;
        t_cm_fault    = 1'b0;
        t_head_tag    = 8'd0;
        sq_release    = 0;
        done_count    = 0;
        late_count    = 0;
        device_reads  = 0;
        unlock_writes = 0;
        head_writes   = 0;
    endtask

    task automatic make_pool(int n, bit [41:0] base);
        pool_n = n;
        for (int i = 0; i < n; i++) pool[i] = base + 42'(i * 7);
        for (int i = 0; i < 4; i++) io_pool[i] = 42'h200_0000_0000 + 42'(i);
    endtask

    task automatic start(bit m);
        clear_model();
        t_mode = m;
        t_rst  = 1'b1;
        steps(3);
        if (drn_ready) fail("drain ready during reset");
        t_rst = 1'b0;
        step();
        if (drn_ready) fail("drain ready in the first cycle after reset");
        if (m_wr_req_valid || hop_rd_valid) fail("request in the first cycle after reset");
    endtask

    // ========================================================================
    // Stimulus
    // ========================================================================
    function automatic drain_t make_store(line_t l);
        drain_t d;
        int     size = 1 << $urandom_range(3);
        int     off  = $urandom_range(64 - size);
        if ($urandom_range(1)) off = off & ~(size - 1);
        d.kind = `NB_DRN_STORE;
        d.line = l;
        d.off  = off[5:0];
        d.mask = ((64'd1 << size) - 1) << off;
        d.data = {$urandom, $urandom};
        // every byte changes memory, so each performed store can be told from the image
        touch(l);
        for (int j = off; j < off + size; j++) begin
            bit [2:0] lane = j[2:0] - d.off[2:0];
            if (d.data[8*lane+:8] == gen_mem[l][8*j+:8]) d.data[8*lane+:8] = ~d.data[8*lane+:8];
            gen_mem[l][8*j+:8] = d.data[8*lane+:8];
        end
        return d;
    endfunction

    function automatic drain_t make_kind(bit [1:0] kind);
        drain_t d = make_store(pool[$urandom_range(pool_n - 1)]);
        d.kind = kind;
        if (kind == `NB_DRN_IO) d.line = io_pool[$urandom_range(3)];
        return d;
    endfunction

    task automatic queue_random(int n, int p_barrier, int p_noop, int p_io);
        for (int i = 0; i < n; i++) begin
            int r = $urandom_range(99);
            if (r < p_barrier) drn_q.push_back(make_kind(`NB_DRN_BARRIER));
            else if (r < p_barrier + p_noop) drn_q.push_back(make_kind(`NB_DRN_NOOP));
            else if (r < p_barrier + p_noop + p_io) drn_q.push_back(make_kind(`NB_DRN_IO));
            else drn_q.push_back(make_store(pool[$urandom_range(pool_n - 1)]));
        end
    endtask

    // run until every queued store is performed and the buffer is empty
    task automatic drain_all(string name, int limit);
        int n = 0;
        while ((drn_q.size() > 0 || drn_cur_valid || !empty || lock_valid) && n < limit) begin
            step();
            n++;
        end
        if (n >= limit) fail($sformatf("%s: store buffer did not drain within %0d cycles", name, limit));
    endtask

    task automatic final_check(string name);
        foreach (ref_mem[l]) begin
            if (mem[l] != ref_mem[l]) fail($sformatf("%s: line %h differs from the reference", name, l));
        end
        foreach (ref_iomem[l]) begin
            if (iomem[l] != ref_iomem[l]) fail($sformatf("%s: IO line %h differs from the reference", name, l));
        end
        if (check_order) begin
            for (int i = 0; i < st.size(); i++) begin
                if (!st[i].visible) begin
                    fail($sformatf("%s: store %0d never performed", name, i));
                    break;
                end
            end
        end
    endtask

    // ========================================================================
    // Store buffer tests
    // ========================================================================
    task automatic test_random(bit m, string name, int n, int p_barrier);
        start(m);
        make_pool(10, 42'h1000 + 42'($urandom_range(255)));
        queue_random(n, p_barrier, 3, 3);
        drain_all(name, 60 * n);
        final_check(name);
        $display("%s: %0d drained, %0d full cycles, %0d search hits, done/miss/order/busy %0d/%0d/%0d/%0d",
                 name, accepted, full_cycles, search_hits, code_count[0], code_count[1], code_count[2], code_count[3]);
    endtask

    task automatic test_mshr_exhausted(bit m, string name);
        start(m);
        nmshr      = 2;
        p_steal    = 10;
        p_resident = 10;
        p_evict    = 5;
        fill_min   = 5;
        fill_max   = 40;
        make_pool(12, 42'h3000);
        queue_random(600, 2, 2, 2);
        drain_all(name, 40000);
        final_check(name);
        $display("%s: %0d drained, %0d full cycles, done/miss/order/busy %0d/%0d/%0d/%0d",
                 name, accepted, full_cycles, code_count[0], code_count[1], code_count[2], code_count[3]);
    endtask

    // TSO: head entry misses, the second entry is resident and refused for order
    task automatic test_dr01();
        drain_t d;
        start(`NB_MODE_TSO);
        p_evict  = 0;
        p_search = 0;
        fill_min = 15;
        fill_max = 15;
        make_pool(2, 42'h4000);
        touch(pool[0]);
        touch(pool[1]);
        resident[pool[0]] = 1'b0;
        resident[pool[1]] = 1'b1;
        p_drain = 100;
        drn_q.push_back(make_store(pool[0]));
        drn_q.push_back(make_store(pool[1]));
        drn_q.push_back(make_store(pool[1]));
        drain_all("dr01_tso", 400);
        final_check("dr01_tso");

        // the same with no MSHR free: the head entry is refused busy
        start(`NB_MODE_TSO);
        p_evict  = 0;
        p_search = 0;
        p_steal  = 0;
        nmshr    = 1;
        make_pool(3, 42'h4100);
        for (int i = 0; i < 3; i++) touch(pool[i]);
        resident[pool[0]] = 1'b0;
        resident[pool[1]] = 1'b1;
        resident[pool[2]] = 1'b0;
        mshr_busy[0] = 1'b1;
        mshr_unc[0]  = 1'b0;
        mshr_line[0] = pool[2];
        mshr_fill[0] = cyc + 25;
        p_drain = 100;
        drn_q.push_back(make_store(pool[0]));
        drn_q.push_back(make_store(pool[1]));
        drn_q.push_back(make_store(pool[1]));
        drain_all("dr01_busy_tso", 400);
        final_check("dr01_busy_tso");
        if (code_count[`NB_WRESP_BUSY] == 0 || code_count[`NB_WRESP_ORDER] == 0) begin
            fail("dr01_busy_tso: no busy or no order refusal seen");
        end
    endtask

    // a store per cycle to distinct resident lines keeps one insert per cycle
    task automatic test_dr12(bit m, string name);
        int    n = 400;
        longint first;
        longint span;
        start(m);
        p_resident = 100;
        p_evict    = 0;
        p_drain    = 100;
        p_search   = 0;
        make_pool(1, 42'h5000);
        for (int i = 0; i < n; i++) drn_q.push_back(make_store(42'h6000 + 42'(i)));
        first = cyc;
        drain_all(name, 20 * n);
        span = cyc - first;
        final_check(name);
        if (full_cycles != 0) fail($sformatf("%s: %0d cycles with the store buffer full", name, full_cycles));
        if (span > n + 12) fail($sformatf("%s: %0d stores took %0d cycles", name, n, span));
        $display("%s: %0d stores in %0d cycles, %0d full cycles", name, n, span, full_cycles);
    endtask

    // a load whose L1D request goes out in the acknowledge cycle finds the bytes
    task automatic test_hold_search();
        drain_t   d;
        int       wait_n = 0;
        bit [2:0] rdw;
        bit [2:0] ldw0;
        bit [2:0] ldw1;
        start(`NB_MODE_RVWMO);
        p_evict    = 0;
        p_search   = 0;
        p_resident = 100;
        make_pool(1, 42'h7000);
        d = make_store(pool[0]);
        drn_q.push_back(d);
        p_drain = 100;
        while (!m_wr_req_valid && wait_n < 50) begin
            step();
            wait_n++;
        end
        step();

        // acknowledge cycle: a replay search now, load searches in the next cycle
        p_search = 100;
        step();
        if (!(m_wr_resp_valid && m_wr_resp_code == `NB_WRESP_DONE)) fail("hold_search: no acknowledge");
        rdw = rps_dw;
        step();
        if (rps_mask != 16'((d.mask >> (8 * rdw)) & 64'hffff)) begin
            fail($sformatf("hold_search: replay search in the acknowledge cycle got mask %h", rps_mask));
        end
        ldw0     = lds_dw[2:0];
        ldw1     = lds_dw[5:3];
        p_search = 0;
        step();
        if (lds_mask[15:0] != 16'((d.mask >> (8 * ldw0)) & 64'hffff) ||
            lds_mask[31:16] != 16'((d.mask >> (8 * ldw1)) & 64'hffff)) begin
            fail($sformatf("hold_search: load searches after the acknowledge got masks %h", lds_mask));
        end
        drain_all("hold_search", 100);
        final_check("hold_search");
    endtask

    // RVWMO barrier: a younger resident store waits behind an older missing one
    task automatic test_barrier();
        drain_t a;
        drain_t b;
        drain_t c;
        start(`NB_MODE_RVWMO);
        p_evict  = 0;
        p_search = 30;
        fill_min = 20;
        fill_max = 20;
        p_drain  = 100;
        make_pool(3, 42'h8000);
        touch(pool[0]);
        touch(pool[1]);
        touch(pool[2]);
        resident[pool[0]] = 1'b0;
        resident[pool[1]] = 1'b1;
        resident[pool[2]] = 1'b1;
        a = make_store(pool[0]);
        b = make_store(pool[1]);
        c = make_store(pool[0]);
        drn_q.push_back(a);
        drn_q.push_back(make_kind(`NB_DRN_BARRIER));
        drn_q.push_back(c);
        drn_q.push_back(b);
        drn_q.push_back(make_store(pool[2]));
        drain_all("barrier_rvwmo", 400);
        final_check("barrier_rvwmo");
    endtask

    // reset in mid-traffic, then traffic again
    task automatic test_reset();
        start(`NB_MODE_RVWMO);
        make_pool(10, 42'h9000);
        check_order = 1'b0;
        queue_random(200, 2, 2, 2);
        steps(60);
        t_rst = 1'b1;
        step();
        if (drn_ready) fail("drain ready during reset");
        step();
        t_rst = 1'b0;
        clear_model();
        defaults();
        make_pool(10, 42'ha000);
        step();
        if (drn_ready || m_wr_req_valid || hop_rd_valid) fail("activity in the first cycle after reset");
        queue_random(200, 2, 2, 2);
        drain_all("reset", 20000);
        final_check("reset");
    endtask

    // ========================================================================
    // Head-op tests
    // ========================================================================
    function automatic bit [63:0] extend(bit [63:0] v, bit [1:0] size, bit sgn);
        /* verilator no_inline_task */
        case (size)
            2'd0: return {{56{sgn & v[7]}}, v[7:0]};
            2'd1: return {{48{sgn & v[15]}}, v[15:0]};
            2'd2: return {{32{sgn & v[31]}}, v[31:0]};
            default: return v;
        endcase
    endfunction

    function automatic bit [63:0] mem_value(bit [47:0] pa, bit io);
        ldata_t l = io ? iomem[pa[47:6]] : mem[pa[47:6]];
        bit [63:0] v;
        for (int k = 0; k < 8; k++) begin
            int j = pa[5:0] + k;
            v[8*k+:8] = (j < 64) ? l[8*j+:8] : 8'h00;
        end
        return v;
    endfunction

    function automatic bit [63:0] amo_ref(bit [3:0] func, bit [63:0] a, bit [63:0] b, bit word);
        /* verilator no_inline_task */
        bit [63:0] sa = word ? {{32{a[31]}}, a[31:0]} : a;
        bit [63:0] sb = word ? {{32{b[31]}}, b[31:0]} : b;
        bit [63:0] ua = word ? {32'd0, a[31:0]} : a;
        bit [63:0] ub = word ? {32'd0, b[31:0]} : b;
        case (func)
            `NB_AMO_SWAP: return b;
            `NB_AMO_ADD:  return a + b;
            `NB_AMO_AND:  return a & b;
            `NB_AMO_OR:   return a | b;
            `NB_AMO_XOR:  return a ^ b;
            `NB_AMO_MIN:  return ($signed(sa) < $signed(sb)) ? a : b;
            `NB_AMO_MAX:  return ($signed(sa) < $signed(sb)) ? b : a;
            `NB_AMO_MINU: return (ua < ub) ? a : b;
            default:      return (ua < ub) ? b : a;
        endcase
    endfunction

    function automatic lmask_t size_mask(bit [1:0] size, bit [5:0] off);
        /* verilator no_inline_task */
        return ((64'd1 << (1 << size)) - 1) << off;
    endfunction

    // present an op at the head and wait for its completion
    task automatic run_head(string name, int limit);
        int n = 0;
        int d0 = done_count;
        t_hd_tag   = t_hd_tag + 8'd1;
        t_head_tag = t_hd_tag;
        t_hd_valid = 1'b1;
        while (done_count == d0 && n < limit) begin
            step();
            n++;
            if (t_cm_valid && !t_cm_resolved && $urandom_range(3) == 0) t_cm_resolved = 1'b1;
            if (t_cm_valid && !t_cm_data_ok && $urandom_range(3) == 0) t_cm_data_ok = 1'b1;
        end
        if (done_count == d0) fail($sformatf("%s: no completion within %0d cycles", name, limit));
        // the op stays at the head for a while before it commits
        steps($urandom_range(4));
        if (done_count != d0 + 1) fail($sformatf("%s: completed %0d times", name, done_count - d0));
        t_hd_valid = 1'b0;
        t_cm_valid = 1'b0;
        t_head_tag = t_hd_tag + 8'd1;
        step();
    endtask

    task automatic set_op(bit [2:0] op, bit [1:0] size, bit [47:0] pa);
        t_hd_op       = op;
        t_hd_size     = size;
        t_hd_pa       = pa;
        t_hd_func     = 8'd0;
        t_hd_signed   = 1'b0;
        t_hd_io       = 1'b0;
        t_hd_fault    = 1'b0;
        t_hd_wait     = (op == `NB_OP_LR) || (op == `NB_OP_LOAD);
        t_cm_valid    = (op == `NB_OP_SC) || (op == `NB_OP_AMO);
        t_cm_op       = op;
        t_cm_pa       = pa;
        t_cm_resolved = 1'b0;
        t_cm_data_ok  = 1'b0;
        t_cm_fault    = 1'b0;
    endtask

    function automatic bit [47:0] rand_pa(line_t l, bit [1:0] size);
        /* verilator no_inline_task */
        bit [5:0] off = 6'($urandom) & ~6'((1 << size) - 1);
        return {l, off};
    endfunction

    task automatic check_late(string name, bit [63:0] expected, int l0);
        if (late_count != l0 + 1) fail($sformatf("%s: %0d late results", name, late_count - l0));
        else if (late_tag != t_hd_tag) fail($sformatf("%s: late result tag %0d, op tag %0d", name, late_tag, t_hd_tag));
        else if (late_data != expected) fail($sformatf("%s: late data %h expected %h", name, late_data, expected));
    endtask

    task automatic test_fences();
        int l0;
        longint t0;
        start(`NB_MODE_RVWMO);
        p_search = 20;
        p_resident = 0;
        fill_min = 10;
        fill_max = 30;
        make_pool(6, 42'hb000);
        for (int i = 0; i < 6; i++) drn_q.push_back(make_store(pool[i]));
        p_drain = 100;
        steps(2);

        // FENCE.TSO completes at once, with stores still buffered
        set_op(`NB_OP_FENCE_TSO, `NB_SZ_DOUBLE, 48'd0);
        t0 = cyc;
        l0 = late_count;
        run_head("fence_tso", 4);
        if (empty) fail("fence_tso: expected stores still buffered");
        if (late_count != l0) fail("fence_tso: late result sent");

        // FENCE waits for the drain
        set_op(`NB_OP_FENCE, `NB_SZ_DOUBLE, 48'd0);
        sq_release = cyc + 30;
        run_head("fence", 500);
        for (int i = 0; i < st.size(); i++) begin
            if (!st[i].visible) fail("fence: completed before the store buffer drained");
        end
        if (late_count != l0) fail("fence: late result sent");
        drain_all("fences", 200);
        final_check("fences");
    endtask

    task automatic test_lr_sc();
        bit [47:0] pa;
        bit [63:0] v;
        int        l0;
        start(`NB_MODE_RVWMO);
        p_search = 20;
        p_evict  = 0;
        make_pool(4, 42'hc000);
        for (int i = 0; i < 4; i++) touch(pool[i]);
        resident[pool[0]] = 1'b0;

        // LR on a missing line, then SC: succeeds and writes
        for (int size = 2; size < 4; size++) begin
            pa = rand_pa(pool[0], size[1:0]);
            set_op(`NB_OP_LR, size[1:0], pa);
            t_hd_signed = 1'b1;
            l0 = late_count;
            run_head("lr", 400);
            check_late("lr", extend(mem_value(pa, 1'b0), size[1:0], 1'b1), l0);
            if (!lock_valid) fail("lr: no lock held after LR");
            set_op(`NB_OP_SC, size[1:0], pa);
            t_cm_data = {$urandom, $urandom};
            v  = t_cm_data;
            l0 = late_count;
            run_head("sc", 400);
            check_late("sc", 64'd0, l0);
            if (lock_valid) fail("sc: lock still held after a successful SC");
            if (extend(mem_value(pa, 1'b0), size[1:0], 1'b0) != extend(v, size[1:0], 1'b0)) begin
                fail("sc: memory does not hold the SC data");
            end
        end

        // SC with no reservation fails and writes nothing
        pa = rand_pa(pool[1], `NB_SZ_DOUBLE);
        v  = mem_value(pa, 1'b0);
        set_op(`NB_OP_SC, `NB_SZ_DOUBLE, pa);
        t_cm_data = ~v;
        l0 = late_count;
        run_head("sc_no_reservation", 400);
        check_late("sc_no_reservation", 64'd1, l0);
        if (mem_value(pa, 1'b0) != v) fail("sc_no_reservation: memory written");

        // LR then SC to another line: unlock with an empty mask, result 1
        pa = rand_pa(pool[2], `NB_SZ_WORD);
        set_op(`NB_OP_LR, `NB_SZ_WORD, pa);
        run_head("lr_other", 400);
        pa = rand_pa(pool[3], `NB_SZ_DOUBLE);
        v  = mem_value(pa, 1'b0);
        set_op(`NB_OP_SC, `NB_SZ_DOUBLE, pa);
        t_cm_data = ~v;
        l0 = unlock_writes;
        run_head("sc_other_line", 400);
        if (unlock_writes != l0 + 1) fail("sc_other_line: no unlock write");
        if (lock_valid) fail("sc_other_line: lock still held");
        if (mem_value(pa, 1'b0) != v) fail("sc_other_line: memory written");

        // LR twice: the first lock is released before the second locked read
        pa = rand_pa(pool[2], `NB_SZ_DOUBLE);
        set_op(`NB_OP_LR, `NB_SZ_DOUBLE, pa);
        run_head("lr_first", 400);
        pa = rand_pa(pool[3], `NB_SZ_DOUBLE);
        set_op(`NB_OP_LR, `NB_SZ_DOUBLE, pa);
        l0 = unlock_writes;
        run_head("lr_second", 400);
        if (unlock_writes != l0 + 1) fail("lr_second: held lock not released first");
        set_op(`NB_OP_SC, `NB_SZ_DOUBLE, pa);
        t_cm_data = {$urandom, $urandom};
        v  = t_cm_data;
        l0 = late_count;
        run_head("sc_after_second_lr", 400);
        check_late("sc_after_second_lr", 64'd0, l0);
        if (mem_value(pa, 1'b0) != v) fail("sc_after_second_lr: memory not written");

        drain_all("lr_sc", 200);
        final_check("lr_sc");
    endtask

    // DR-06: an SC after the lock timeout fails even before any invalidation
    task automatic test_lock_timeout();
        bit [47:0] pa;
        bit [63:0] remote;
        int        l0;
        int        n;
        start(`NB_MODE_TSO);
        p_evict = 0;
        make_pool(2, 42'hd000);
        touch(pool[0]);
        resident[pool[0]] = 1'b1;
        pa = rand_pa(pool[0], `NB_SZ_DOUBLE);
        set_op(`NB_OP_LR, `NB_SZ_DOUBLE, pa);
        run_head("lr_timeout", 400);
        l0 = unlock_writes;
        n  = 0;
        while (unlock_writes == l0 && n < 200) begin
            step();
            n++;
        end
        if (unlock_writes == l0) fail("lock_timeout: no unlock after the timeout");
        else if (last_unlock_cyc - lock_grant_cyc > LOCK_TIMEOUT + 4) begin
            fail($sformatf("lock_timeout: unlock %0d cycles after the lock", last_unlock_cyc - lock_grant_cyc));
        end

        // the other hart writes the line; its invalidation is not reported yet
        steps(4);
        remote = {$urandom, $urandom};
        for (int k = 0; k < 8; k++) begin
            mem[pa[47:6]][8*(pa[5:0]+k)+:8]     = remote[8*k+:8];
            ref_mem[pa[47:6]][8*(pa[5:0]+k)+:8] = remote[8*k+:8];
            vis_mem[pa[47:6]][8*(pa[5:0]+k)+:8] = remote[8*k+:8];
        end
        set_op(`NB_OP_SC, `NB_SZ_DOUBLE, pa);
        t_cm_data = ~remote;
        l0 = late_count;
        run_head("sc_after_timeout", 400);
        check_late("sc_after_timeout", 64'd1, l0);
        if (mem_value(pa, 1'b0) != remote) fail("sc_after_timeout: the remote store was lost");
        drain_all("lock_timeout", 200);
        final_check("lock_timeout");
    endtask

    // a lock timeout while stores stream through the buffer
    task automatic test_lock_traffic();
        bit [47:0] pa;
        int        l0;
        int        n = 0;
        start(`NB_MODE_TSO);
        make_pool(8, 42'hd800);
        touch(pool[0]);
        resident[pool[0]] = 1'b1;
        pa = rand_pa(pool[0], `NB_SZ_WORD);
        set_op(`NB_OP_LR, `NB_SZ_WORD, pa);
        run_head("lr_traffic", 400);
        l0 = unlock_writes;
        queue_random(300, 0, 2, 0);
        p_drain = 100;
        while (unlock_writes == l0 && n < 400) begin
            step();
            n++;
        end
        if (unlock_writes == l0) fail("lock_traffic: no unlock after the timeout");
        else if (last_unlock_cyc - lock_grant_cyc > LOCK_TIMEOUT + 4) begin
            fail($sformatf("lock_traffic: unlock %0d cycles after the lock", last_unlock_cyc - lock_grant_cyc));
        end
        drain_all("lock_traffic", 20000);
        final_check("lock_traffic");
    endtask

    task automatic test_amo(bit m);
        bit [47:0] pa;
        bit [63:0] operand;
        bit [63:0] expect_new;
        int        l0;
        start(m);
        p_evict  = 3;
        p_search = 20;
        make_pool(4, 42'he000);
        for (int func = 0; func < 9; func++) begin
            for (int size = 2; size < 4; size++) begin
                line_t l = pool[$urandom_range(3)];
                touch(l);
                // a few stores to drain first
                for (int i = 0; i < 3; i++) drn_q.push_back(make_store(pool[$urandom_range(3)]));
                pa      = rand_pa(l, size[1:0]);
                operand = {$urandom, $urandom};
                if ($urandom_range(1)) operand[size == 2 ? 31 : 63] = 1'b1;
                set_op(`NB_OP_AMO, size[1:0], pa);
                t_hd_func = 8'(func);
                t_cm_data = operand;
                sq_release = cyc + $urandom_range(3);
                l0 = late_count;
                run_head($sformatf("amo_%0d_%0d", func, size), 800);
                check_late($sformatf("amo_%0d_%0d", func, size), extend(locked_value, size[1:0], 1'b1), l0);
                expect_new = amo_ref(func[3:0], locked_value, operand, size == 2);
                if (extend(mem_value(pa, 1'b0), size[1:0], 1'b0) != extend(expect_new, size[1:0], 1'b0)) begin
                    fail($sformatf("amo_%0d_%0d: memory %h expected %h", func, size,
                                   mem_value(pa, 1'b0), expect_new));
                end
            end
        end
        drain_all("amo", 400);
        final_check("amo");
    endtask

    task automatic test_io_load();
        bit [47:0] pa;
        int        l0;
        int        r0;
        start(`NB_MODE_RVWMO);
        p_evict = 0;
        make_pool(1, 42'hf000);
        for (int i = 0; i < 24; i++) begin
            bit [1:0] size = 2'($urandom);
            line_t    l    = io_pool[$urandom_range(3)];
            touch_io(l);
            pa = rand_pa(l, size);
            set_op(`NB_OP_LOAD, size, pa);
            t_hd_io     = 1'b1;
            t_hd_signed = $urandom_range(1);
            p_io_hit    = (i % 2) ? 100 : 0;
            l0 = late_count;
            r0 = device_reads;
            run_head("io_load", 400);
            check_late("io_load", extend(mem_value(pa, 1'b1), size, t_hd_signed), l0);
            if (device_reads != r0 + 1) fail($sformatf("io_load: %0d device reads", device_reads - r0));
        end
        drain_all("io_load", 200);
        final_check("io_load");
    endtask

    task automatic test_faults();
        int l0;
        int r0;
        start(`NB_MODE_RVWMO);
        make_pool(1, 42'hf100);
        touch(pool[0]);
        set_op(`NB_OP_LR, `NB_SZ_DOUBLE, {pool[0], 6'd0});
        t_hd_fault = 1'b1;
        t_hd_wait  = 1'b0;
        l0 = late_count;
        r0 = head_writes;
        run_head("lr_fault", 50);
        set_op(`NB_OP_AMO, `NB_SZ_DOUBLE, {pool[0], 6'd8});
        t_cm_fault = 1'b1;
        run_head("amo_fault", 50);
        set_op(`NB_OP_SC, `NB_SZ_WORD, {pool[0], 6'd16});
        t_cm_fault = 1'b1;
        run_head("sc_fault", 50);
        if (late_count != l0) fail("faults: late result sent");
        if (head_writes != r0 || lock_valid) fail("faults: a faulted op accessed the L1D");
        drain_all("faults", 100);
    endtask

    // ========================================================================
    // Main
    // ========================================================================
    initial begin
        string test;
        if (!$value$plusargs("TEST=%s", test)) test = "all";
        debug = $test$plusargs("DEBUG");
        cyc    = 0;
        errors = 0;
        defaults();
        clear_model();
        t_rst  = 1'b1;
        t_mode = 1'b0;
        rst    = 1'b1;
        mode   = 1'b0;
        pool_n = 0;

        if (test == "all" || test == "random") begin
            defaults();
            test_random(`NB_MODE_RVWMO, "random_rvwmo", 1500, 4);
            defaults();
            test_random(`NB_MODE_TSO, "random_tso", 1500, 4);
            defaults();
            p_resident = 30;
            p_evict    = 6;
            fill_min   = 1;
            fill_max   = 4;
            test_random(`NB_MODE_TSO, "random_tso_miss", 1500, 0);
        end
        if (test == "all" || test == "mshr") begin
            defaults();
            test_mshr_exhausted(`NB_MODE_RVWMO, "mshr_rvwmo");
            defaults();
            test_mshr_exhausted(`NB_MODE_TSO, "mshr_tso");
        end
        if (test == "all" || test == "dr01") begin
            defaults();
            test_dr01();
        end
        if (test == "all" || test == "dr12") begin
            defaults();
            test_dr12(`NB_MODE_RVWMO, "dr12_rvwmo");
            defaults();
            test_dr12(`NB_MODE_TSO, "dr12_tso");
        end
        if (test == "all" || test == "hold") begin
            defaults();
            test_hold_search();
        end
        if (test == "all" || test == "barrier") begin
            defaults();
            test_barrier();
        end
        if (test == "all" || test == "reset") begin
            defaults();
            test_reset();
        end
        if (test == "all" || test == "head") begin
            defaults();
            test_fences();
            defaults();
            test_lr_sc();
            defaults();
            test_lock_timeout();
            defaults();
            test_amo(`NB_MODE_RVWMO);
            defaults();
            test_amo(`NB_MODE_TSO);
            defaults();
            test_lock_traffic();
            defaults();
            test_io_load();
            defaults();
            test_faults();
        end

        if (errors != 0) $fatal(1, "FAIL tb_store_buffer: %0d errors", errors);
        $display("PASS tb_store_buffer");
        $finish;
    end

endmodule
