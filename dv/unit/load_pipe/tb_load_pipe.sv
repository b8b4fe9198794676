// ============================================================================
// tb_load_pipe.sv : load pipe unit testbench
// ============================================================================
`include "nb_lsu_defs.vh"

module tb_load_pipe #(
    parameter EPOCH_W = 3
);

    localparam LQ_DEPTH = 96;
    localparam SQ_DEPTH = 64;
    localparam LQ_IDX_W = $clog2(LQ_DEPTH);
    localparam SQ_PTR_W = $clog2(SQ_DEPTH) + 1;
    localparam NB = `NB_BUCKETS;
    localparam BUCKET_W = `NB_BUCKET_W;
    localparam HIST = 16;
    localparam PAGE_BYTES = 4096;
    localparam LINE_BYTES = 64;
    localparam GIDX_W = `NB_GRAN_SET_W;
    localparam GTAG_W = `NB_GRAN_W - GIDX_W;
    localparam int NOW_NONE = 0;
    localparam int NOW_WALK = 1;
    localparam int NOW_LEFT = 2;
    localparam int NOW_DATA = 3;

    // ========================================================================
    // DUT signals
    // ========================================================================
    logic                  clk = 1'b0;
    logic                  rst = 1'b1;
    logic                  s_ld_valid;
    logic                  s_ld_ready;
    logic [           7:0] s_ld_tag;
    logic [  LQ_IDX_W-1:0] s_ld_lq_idx;
    logic [          63:0] s_ld_base;
    logic [          63:0] s_ld_offset;
    logic                  m_ld_wake_valid;
    logic [           7:0] m_ld_wake_tag;
    logic                  m_ld_wb_valid;
    logic [           7:0] m_ld_wb_tag;
    logic [          63:0] m_ld_wb_data;
    logic                  m_ld_wb_fault;
    logic                  m_ld_cancel;
    logic                  m_tlb_req_valid;
    logic [          63:0] m_tlb_req_vaddr;
    logic                  m_tlb_req_store;
    logic                  m_tlb_resp_hit;
    logic [          47:0] m_tlb_resp_paddr;
    logic [           1:0] m_tlb_resp_fault;
    logic                  m_tlb_resp_io;
    logic                  m_l1_req_valid;
    logic [          11:0] m_l1_req_offset;
    logic [           1:0] m_l1_req_size;
    logic [          35:0] m_l1_tag_ppn;
    logic                  m_l1_tag_kill;
    logic                  m_l1_resp_valid;
    logic [           1:0] m_l1_resp_code;
    logic [           3:0] m_l1_resp_mshr;
    logic [         127:0] m_l1_resp_data;
    logic                  flush_valid;
    logic [           7:0] flush_tag;
    logic [           7:0] head_tag;
    logic [  LQ_IDX_W-1:0] l0_idx;
    logic [           1:0] l0_size;
    logic                  l0_signed;
    logic [           2:0] l0_op;
    logic [  SQ_PTR_W-1:0] l0_sq_pos;
    logic                  l0_pred_valid;
    logic [  SQ_PTR_W-1:0] l0_pred_sq;
    logic                  rei_valid;
    logic [  LQ_IDX_W-1:0] rei_idx;
    logic [           7:0] rei_tag;
    logic [          63:0] rei_va;
    logic [           1:0] rei_size;
    logic                  rei_signed;
    logic [           2:0] rei_op;
    logic [  SQ_PTR_W-1:0] rei_sq_pos;
    logic                  rei_accept;
    logic                  srch_valid;
    logic [          41:0] srch_line;
    logic [          63:0] srch_mask;
    logic [           5:0] srch_off;
    logic [  SQ_PTR_W-1:0] srch_sq_pos;
    logic                  srch_fwd;
    logic [          63:0] srch_data;
    logic                  srch_wait;
    logic [  SQ_PTR_W-1:0] srch_wait_ptr;
    logic                  srch_wait_data;
    logic                  srch_unres;
    logic [          10:0] srch_unres_ssit;
    logic [  SQ_PTR_W-1:0] srch_bound;
    logic [  SQ_PTR_W-1:0] pred_ptr;
    logic                  pred_pending;
    logic                  sbs_valid;
    logic [          41:0] sbs_line;
    logic [           2:0] sbs_dw;
    logic [         127:0] sbs_data;
    logic [          15:0] sbs_mask;
    logic [NB*EPOCH_W-1:0] snoop_epochs;
    logic [   EPOCH_W-1:0] fill_epoch;
    logic [   EPOCH_W-1:0] rpl_epoch;
    logic [        NB-1:0] snoop_wrap;
    logic                  fill_wrap;
    logic                  rpl_wrap;
    logic                  seq_wrap;
    logic                  walk_done;
    logic [  SQ_PTR_W-1:0] sq_head_ptr;
    logic                  sq_data_valid;
    logic [  SQ_PTR_W-2:0] sq_data_idx;
    logic                  wr_valid;
    logic [  LQ_IDX_W-1:0] wr_idx;
    logic                  wr_done;
    logic                  wr_fault;
    logic [           2:0] wr_wake;
    logic [  SQ_PTR_W-1:0] wr_wake_id;
    logic                  wr_wake_data;
    logic                  wr_wake_now;
    logic [          63:0] wr_va;
    logic [          47:0] wr_pa;
    logic [          41:0] wr_pa_hi;
    logic                  wr_split;
    logic                  wr_io;
    logic [          63:0] wr_value;
    logic                  wr_unres;
    logic [          10:0] wr_unres_ssit;
    logic [   EPOCH_W-1:0] wr_snoop0;
    logic [   EPOCH_W-1:0] wr_snoop1;
    logic [  BUCKET_W-1:0] wr_bucket0;
    logic [  BUCKET_W-1:0] wr_bucket1;
    logic [   EPOCH_W-1:0] wr_fill;
    logic [   EPOCH_W-1:0] wr_rpl;
    logic                  wr_wrapped;
    logic [  SQ_PTR_W-1:0] wr_bound;
    logic [    GIDX_W-1:0] wr_gran0;
    logic [    GIDX_W-1:0] wr_gran1;
    logic                  wr_gran1_en;
    logic                  fault_valid;
    logic [           7:0] fault_tag;
    logic [           3:0] fault_cause;
    logic [          63:0] fault_vaddr;
    logic                  cnt_fwd_sq;
    logic                  cnt_fwd_sb;

    always #10 clk = ~clk;

    nb_lsu_load_pipe #(
        .LQ_DEPTH(LQ_DEPTH),
        .SQ_DEPTH(SQ_DEPTH),
        .EPOCH_W (EPOCH_W)
    ) dut (
        .clk             (clk),
        .rst             (rst),
        .s_ld_valid      (s_ld_valid),
        .s_ld_ready      (s_ld_ready),
        .s_ld_tag        (s_ld_tag),
        .s_ld_lq_idx     (s_ld_lq_idx),
        .s_ld_base       (s_ld_base),
        .s_ld_offset     (s_ld_offset),
        .m_ld_wake_valid (m_ld_wake_valid),
        .m_ld_wake_tag   (m_ld_wake_tag),
        .m_ld_wb_valid   (m_ld_wb_valid),
        .m_ld_wb_tag     (m_ld_wb_tag),
        .m_ld_wb_data    (m_ld_wb_data),
        .m_ld_wb_fault   (m_ld_wb_fault),
        .m_ld_cancel     (m_ld_cancel),
        .m_tlb_req_valid (m_tlb_req_valid),
        .m_tlb_req_vaddr (m_tlb_req_vaddr),
        .m_tlb_req_store (m_tlb_req_store),
        .m_tlb_resp_hit  (m_tlb_resp_hit),
        .m_tlb_resp_paddr(m_tlb_resp_paddr),
        .m_tlb_resp_fault(m_tlb_resp_fault),
        .m_tlb_resp_io   (m_tlb_resp_io),
        .m_l1_req_valid  (m_l1_req_valid),
        .m_l1_req_offset (m_l1_req_offset),
        .m_l1_req_size   (m_l1_req_size),
        .m_l1_tag_ppn    (m_l1_tag_ppn),
        .m_l1_tag_kill   (m_l1_tag_kill),
        .m_l1_resp_valid (m_l1_resp_valid),
        .m_l1_resp_code  (m_l1_resp_code),
        .m_l1_resp_mshr  (m_l1_resp_mshr),
        .m_l1_resp_data  (m_l1_resp_data),
        .flush_valid     (flush_valid),
        .flush_tag       (flush_tag),
        .head_tag        (head_tag),
        .l0_idx          (l0_idx),
        .l0_size         (l0_size),
        .l0_signed       (l0_signed),
        .l0_op           (l0_op),
        .l0_sq_pos       (l0_sq_pos),
        .l0_pred_valid   (l0_pred_valid),
        .l0_pred_sq      (l0_pred_sq),
        .rei_valid       (rei_valid),
        .rei_idx         (rei_idx),
        .rei_tag         (rei_tag),
        .rei_va          (rei_va),
        .rei_size        (rei_size),
        .rei_signed      (rei_signed),
        .rei_op          (rei_op),
        .rei_sq_pos      (rei_sq_pos),
        .rei_accept      (rei_accept),
        .srch_valid      (srch_valid),
        .srch_line       (srch_line),
        .srch_mask       (srch_mask),
        .srch_off        (srch_off),
        .srch_sq_pos     (srch_sq_pos),
        .srch_fwd        (srch_fwd),
        .srch_data       (srch_data),
        .srch_wait       (srch_wait),
        .srch_wait_ptr   (srch_wait_ptr),
        .srch_wait_data  (srch_wait_data),
        .srch_unres      (srch_unres),
        .srch_unres_ssit (srch_unres_ssit),
        .srch_bound      (srch_bound),
        .pred_ptr        (pred_ptr),
        .pred_pending    (pred_pending),
        .sbs_valid       (sbs_valid),
        .sbs_line        (sbs_line),
        .sbs_dw          (sbs_dw),
        .sbs_data        (sbs_data),
        .sbs_mask        (sbs_mask),
        .snoop_epochs    (snoop_epochs),
        .fill_epoch      (fill_epoch),
        .rpl_epoch       (rpl_epoch),
        .snoop_wrap      (snoop_wrap),
        .fill_wrap       (fill_wrap),
        .rpl_wrap        (rpl_wrap),
        .seq_wrap        (seq_wrap),
        .walk_done       (walk_done),
        .sq_head_ptr     (sq_head_ptr),
        .sq_data_valid   (sq_data_valid),
        .sq_data_idx     (sq_data_idx),
        .wr_valid        (wr_valid),
        .wr_idx          (wr_idx),
        .wr_done         (wr_done),
        .wr_fault        (wr_fault),
        .wr_wake         (wr_wake),
        .wr_wake_id      (wr_wake_id),
        .wr_wake_data    (wr_wake_data),
        .wr_wake_now     (wr_wake_now),
        .wr_va           (wr_va),
        .wr_pa           (wr_pa),
        .wr_pa_hi        (wr_pa_hi),
        .wr_split        (wr_split),
        .wr_io           (wr_io),
        .wr_value        (wr_value),
        .wr_unres        (wr_unres),
        .wr_unres_ssit   (wr_unres_ssit),
        .wr_snoop0       (wr_snoop0),
        .wr_snoop1       (wr_snoop1),
        .wr_bucket0      (wr_bucket0),
        .wr_bucket1      (wr_bucket1),
        .wr_fill         (wr_fill),
        .wr_rpl          (wr_rpl),
        .wr_wrapped      (wr_wrapped),
        .wr_bound        (wr_bound),
        .wr_gran0        (wr_gran0),
        .wr_gran1        (wr_gran1),
        .wr_gran1_en     (wr_gran1_en),
        .fault_valid     (fault_valid),
        .fault_tag       (fault_tag),
        .fault_cause     (fault_cause),
        .fault_vaddr     (fault_vaddr),
        .cnt_fwd_sq      (cnt_fwd_sq),
        .cnt_fwd_sb      (cnt_fwd_sb)
    );

    // ========================================================================
    // Bookkeeping
    // ========================================================================
    int cyc;
    int errors;

    typedef struct {
        bit [7:0]  tag;
        int        lq;
        bit [63:0] va;
        int        size;
        bit        sign_ext;
        bit [2:0]  op;
        int        sq_pos;
        bit        pred_valid;
        int        pred_sq;
        int        t0;
        bit        split;
        bit [63:0] va_hi;
        bit        wake;
        bit        flushed;
        int        flush_at;
        // expected outcome
        bit        exp_fault;
        bit [3:0]  exp_cause;
        bit [63:0] exp_fva;
        bit [2:0]  exp_wake;
        int        exp_id;
        bit        exp_wdata;
        bit        exp_now;
        int        now_kind;
        int        now_id;
        bit [63:0] exp_value;
        bit        exp_io;
        bit        exp_fwd;
        bit        exp_sb;
        bit        exp_unres;
        int        exp_bound;
        bit [GIDX_W-1:0] exp_gran0;
        bit [GIDX_W-1:0] exp_gran1;
        bit        exp_gran1_en;
        bit [44:0] exp_gaddr0;
        bit [44:0] exp_gaddr1;
        bit [47:0] exp_pa;
        bit [47:0] exp_pa_hi;
        bit        exp_pa_known;
    } inst_t;

    inst_t flight[$];

    // a store that resolves a set number of cycles after the next load issues
    int    late_store;
    int    late_delay;

    // LQ entries seen by the pipe
    typedef struct {
        bit [7:0]  tag;
        bit [63:0] va;
        int        size;
        bit        sign_ext;
        bit [2:0]  op;
        int        sq_pos;
        bit        pred_valid;
        int        pred_sq;
        bit        parked;
        bit [2:0]  cause;
    } lqe_t;

    lqe_t        lq            [LQ_DEPTH];

    // statistics of the current run
    int          st_wb;
    int          st_fault;
    int          st_cancel;
    int          st_split;
    int          st_fwd_sq;
    int          st_fwd_sb;
    int          st_wrapped;
    int          st_nowrap;
    int          st_park       [       8];
    int          st_flush_stage[       5];
    int          st_now;
    int          st_split_now;
    int          st_split_park;
    int          st_reissue;
    int          st_bound;
    int          st_bound_first;
    int          st_gran1;

    // ========================================================================
    // Environment models
    // ========================================================================
    bit          tlb_miss      [bit        [51:0]];
    bit   [ 1:0] tlb_fault     [bit        [51:0]];
    bit          tlb_io        [bit        [51:0]];
    int          l1_miss       [bit        [41:0]];
    bit          l1_retry      [bit        [41:0]];
    bit   [ 7:0] mem_wr        [bit        [47:0]];
    bit   [63:0] sb_mask       [bit        [41:0]];
    bit   [ 7:0] sb_byte       [bit        [47:0]];
    bit          pend          [int];

    typedef struct {
        int        ptr;
        bit        resolved;
        int        resolve_at;
        bit [47:0] pa;
        int        nbytes;
        bit        has_data;
        bit        plain;
        bit [63:0] data;
    } st_t;

    st_t stores[$];

    function automatic bit [47:0] map_pa(bit [63:0] va);
        bit [35:0] ppn;
        ppn = va[47:12] ^ 36'h5_a5a5_a5a5;
        return {ppn, va[11:0]};
    endfunction

    function automatic bit [7:0] mem_byte(bit [47:0] pa);
        bit [47:0] h;
        if (mem_wr.exists(pa)) return mem_wr[pa];
        h = pa * 48'h9d + (pa >> 7) * 48'h3b + (pa >> 17);
        return h[7:0] ^ h[15:8];
    endfunction

    function automatic bit [41:0] line_of(bit [63:0] va);
        bit [47:0] p;
        p = map_pa(va);
        return p[47:6];
    endfunction

    function automatic bit noncanon(bit [63:0] va);
        return !((&va[63:47]) || !(|va[63:47]));
    endfunction

    // set of a granule: XOR fold of the granule address
    function automatic bit [GIDX_W-1:0] gran_hash(bit [44:0] g);
        bit [GIDX_W-1:0] idx;
        idx = 0;
        for (int b = 0; b < 45; b++) idx[b%GIDX_W] ^= g[b];
        return idx;
    endfunction

    // snoop bucket: the line's number within its 4 KiB page
    function automatic bit [BUCKET_W-1:0] bucket_of(bit [63:0] a);
        return BUCKET_W'((a % PAGE_BYTES) / LINE_BYTES);
    endfunction

    // store queue rule for one half
    task automatic sq_rule(input bit [41:0] line, input bit [63:0] mask, input int off,
                           input int sq_pos, input int when, output bit fwd, output bit [63:0] data,
                           output bit wt, output int wptr, output bit wdata, output bit unres,
                           output int ssit, output int bound);
        int best;
        int ubest;
        int uold;
        best  = -1;
        ubest = -1;
        uold  = -1;
        bound = 0;
        fwd   = 0;
        wt    = 0;
        wptr  = 0;
        wdata = 0;
        unres = 0;
        ssit  = 0;
        data  = 64'hdead_beef_dead_beef;
        for (int i = 0; i < stores.size(); i++) begin
            bit [63:0] smask;
            if (stores[i].ptr >= sq_pos) continue;
            if (!stores[i].resolved &&
                !(stores[i].resolve_at >= 0 && when >= stores[i].resolve_at)) begin
                if (ubest < 0 || stores[ubest].ptr < stores[i].ptr) ubest = i;
                if (uold < 0 || stores[uold].ptr > stores[i].ptr) uold = i;
                continue;
            end
            if (stores[i].pa[47:6] != line) continue;
            smask = ((64'h1 << stores[i].nbytes) - 1) << stores[i].pa[5:0];
            if ((smask & mask) == 0) continue;
            if (best < 0 || stores[best].ptr < stores[i].ptr) best = i;
        end
        if (ubest >= 0) begin
            unres = 1;
            ssit  = stores[ubest].ptr * 5 + 1;
            bound = sq_pos - stores[uold].ptr;
        end
        if (best >= 0) begin
            bit [63:0] smask;
            bit        covers;
            smask  = ((64'h1 << stores[best].nbytes) - 1) << stores[best].pa[5:0];
            covers = ((smask & mask) == mask);
            if (covers && stores[best].has_data && stores[best].plain) begin
                fwd  = 1;
                data = stores[best].data >> (8 * (off - stores[best].pa[5:0]));
                // the bound is the store after the forwarding one when that is later
                if (uold >= 0 && stores[best].ptr + 1 > stores[uold].ptr)
                    bound = sq_pos - stores[best].ptr - 1;
            end else begin
                wt    = 1;
                wptr  = stores[best].ptr;
                wdata = covers && stores[best].plain && !stores[best].has_data;
            end
        end
    endtask

    // ------------------------------------------------------------------------
    // Reference outcome of one access, per half then merged
    // ------------------------------------------------------------------------
    task automatic predict(inout inst_t x);
        int        nb;
        int        nh;
        bit [63:0] half_va       [2];
        int        half_bytes    [2];
        bit        half_fault    [2];
        bit [ 3:0] half_cause    [2];
        bit        half_tlb_miss [2];
        bit        half_io       [2];
        bit        half_wait     [2];
        int        half_wait_ptr [2];
        bit        half_wait_data[2];
        bit        half_l1_miss  [2];
        int        half_mshr     [2];
        bit        half_l1_retry [2];
        bit        half_fwd      [2];
        bit        half_sb       [2];
        bit        half_unres    [2];
        int        half_ssit     [2];
        int        half_bound    [2];
        bit [ 7:0] bytes         [8];
        bit [47:0] half_pa       [2];
        bit        lr;
        bit        misal;
        bit        pred;
        int        k;
        bit [63:0] v;

        nb            = 1 << x.size;
        lr            = (x.op == `NB_OP_LR);
        misal         = lr && ((x.va % nb) != 0);
        x.split       = !misal && ((x.va[5:0] + nb) > 64);
        x.va_hi       = {x.va[63:6] + 58'd1, 6'd0};
        x.wake        = (x.op == `NB_OP_LOAD) && !x.split && !noncanon(x.va);
        nh            = x.split ? 2 : 1;
        half_va[0]    = x.va;
        half_bytes[0] = x.split ? 64 - x.va[5:0] : nb;
        half_va[1]    = x.va_hi;
        half_bytes[1] = nb - half_bytes[0];
        k             = 0;

        for (int h = 0; h < nh; h++) begin
            bit [51:0] vpn;
            bit [63:0] mask;
            vpn               = half_va[h][63:12];
            half_fault[h]     = 0;
            half_cause[h]     = 0;
            half_tlb_miss[h]  = tlb_miss.exists(vpn);
            half_io[h]        = 0;
            half_wait[h]      = 0;
            half_wait_ptr[h]  = 0;
            half_wait_data[h] = 0;
            half_l1_miss[h]   = 0;
            half_mshr[h]      = 0;
            half_l1_retry[h]  = 0;
            half_fwd[h]       = 0;
            half_sb[h]        = 0;
            half_unres[h]     = 0;
            half_ssit[h]      = 0;
            half_bound[h]     = 0;
            half_pa[h]        = map_pa(half_va[h]);
            if (h == 0 && misal) begin
                half_fault[h] = 1;
                half_cause[h] = `NB_CAUSE_LD_MISALIGN;
            end else if (noncanon(half_va[h])) begin
                half_fault[h] = 1;
                half_cause[h] = `NB_CAUSE_LD_PAGE;
            end else if (!half_tlb_miss[h] && tlb_fault.exists(vpn)) begin
                half_fault[h] = 1;
                half_cause[h] = tlb_fault[vpn] == `NB_TLB_PAGE ? `NB_CAUSE_LD_PAGE : `NB_CAUSE_LD_ACCESS;
            end else if (lr && !half_tlb_miss[h] && tlb_io.exists(vpn)) begin
                half_fault[h] = 1;
                half_cause[h] = `NB_CAUSE_LD_ACCESS;
            end
            if (!half_tlb_miss[h]) half_io[h] = tlb_io.exists(vpn);
            mask = ((64'h1 << half_bytes[h]) - 1) << half_pa[h][5:0];
            if (!half_tlb_miss[h]) begin
                bit [63:0] d;
                bit        need;
                sq_rule(half_pa[h][47:6], mask, half_pa[h][5:0], x.sq_pos, x.t0 + 3 + h,
                        half_fwd[h], d, half_wait[h], half_wait_ptr[h], half_wait_data[h],
                        half_unres[h], half_ssit[h], half_bound[h]);
                need = 0;
                for (int i = 0; i < half_bytes[h]; i++) begin
                    bit [47:0] pa;
                    pa = half_pa[h] + i;
                    if (half_fwd[h]) begin
                        bytes[k+i] = d[8*i+:8];
                    end else if (sb_mask.exists(pa[47:6]) && sb_mask[pa[47:6]][pa[5:0]]) begin
                        bytes[k+i] = sb_byte[pa];
                        half_sb[h] = 1;
                    end else begin
                        bytes[k+i] = mem_byte(pa);
                    end
                end
                // every half not forwarded from the store queue needs an L1D hit
                need = !half_fwd[h];
                if (need) begin
                    if (l1_miss.exists(half_pa[h][47:6])) begin
                        half_l1_miss[h] = 1;
                        half_mshr[h]    = l1_miss[half_pa[h][47:6]];
                    end else if (l1_retry.exists(half_pa[h][47:6])) begin
                        half_l1_retry[h] = 1;
                    end
                end
            end
            k = k + half_bytes[h];
        end

        // merge the halves in priority order
        pred           = x.pred_valid && pend.exists(x.pred_sq);
        x.exp_fault    = half_fault[0] || (x.split && half_fault[1]);
        x.exp_cause    = half_fault[0] ? half_cause[0] : half_cause[1];
        x.exp_fva      = half_fault[0] ? half_va[0] : half_va[1];
        x.exp_io       = half_io[0] || (x.split && half_io[1]);
        x.exp_fwd      = half_fwd[0] || (x.split && half_fwd[1]);
        x.exp_sb       = half_sb[0] || (x.split && half_sb[1]);
        x.exp_unres    = half_unres[0] || (x.split && half_unres[1]);
        x.exp_bound    = half_unres[0] ? half_bound[0] : 0;
        if (x.split && half_unres[1] && half_bound[1] > x.exp_bound) x.exp_bound = half_bound[1];
        x.exp_gaddr0   = half_pa[0][47:3];
        x.exp_gaddr1   = x.split ? {half_pa[1][47:6], 3'b000} : half_pa[0][47:3] + 45'd1;
        x.exp_gran0    = gran_hash(x.exp_gaddr0);
        x.exp_gran1_en = x.split || (half_pa[0][2:0] + nb > 8);
        x.exp_gran1    = gran_hash(x.exp_gaddr1);
        x.exp_pa       = half_pa[0];
        x.exp_pa_hi    = x.split ? half_pa[1] : half_pa[0];
        x.exp_pa_known = !(half_tlb_miss[0] || (x.split && half_tlb_miss[1]));
        x.exp_wake     = `NB_WAKE_NONE;
        x.exp_id       = 0;
        x.exp_wdata    = 0;
        x.exp_now      = 0;
        x.now_kind     = NOW_NONE;
        x.now_id       = 0;
        if (x.exp_fault) begin
            x.exp_wake = `NB_WAKE_NONE;
        end else if (half_tlb_miss[0] || (x.split && half_tlb_miss[1])) begin
            x.exp_wake = `NB_WAKE_TLB;
            if (x.split && half_tlb_miss[0] && !half_tlb_miss[1]) x.now_kind = NOW_WALK;
        end else if (lr || x.exp_io) begin
            x.exp_wake = `NB_WAKE_HEAD;
        end else if (pred) begin
            x.exp_wake = `NB_WAKE_PRED;
            x.exp_id   = x.pred_sq;
        end else if (half_wait[0] || (x.split && half_wait[1])) begin
            x.exp_wake = `NB_WAKE_STORE;
            if (x.split && half_wait[1]) begin
                x.exp_id    = half_wait_ptr[1];
                x.exp_wdata = half_wait_data[1];
            end else begin
                x.exp_id    = half_wait_ptr[0];
                x.exp_wdata = half_wait_data[0];
                x.now_kind  = !x.split ? NOW_NONE : half_wait_data[0] ? NOW_DATA : NOW_LEFT;
                x.now_id    = half_wait_ptr[0];
            end
        end else if (half_l1_miss[0] || (x.split && half_l1_miss[1])) begin
            x.exp_wake = `NB_WAKE_L1_MISS;
            x.exp_id   = half_l1_miss[0] ? half_mshr[0] : half_mshr[1];
        end else if (half_l1_retry[0] || (x.split && half_l1_retry[1])) begin
            x.exp_wake = `NB_WAKE_L1_RETRY;
        end

        // value, extended by size
        v = 0;
        for (int i = 0; i < nb; i++) v[8*i+:8] = bytes[i];
        if (x.sign_ext && nb < 8 && v[8*nb-1]) v = v | (~64'h0 << (8 * nb));
        x.exp_value = v;
    endtask

    // ========================================================================
    // Epoch history
    // ========================================================================
    bit [EPOCH_W-1:0] h_snoop     [HIST] [NB];
    bit [EPOCH_W-1:0] h_fill      [HIST];
    bit [EPOCH_W-1:0] h_rpl       [HIST];
    bit [     NB-1:0] h_swrap     [HIST];
    bit               h_fwrap     [HIST];
    bit               h_rwrap     [HIST];
    bit               h_qwrap     [HIST];
    bit               h_walk      [HIST];
    bit               h_left_v    [HIST];
    bit [SQ_PTR_W-1:0] h_left_ptr [HIST];
    bit               h_data_v    [HIST];
    int               h_data_idx  [HIST];

    // wake events: rates, and one event planned against the next load
    int               ev_rate;
    int               sq_head;
    bit [SQ_PTR_W-1:0] head_prev;
    int               plan_kind;
    int               plan_delay;
    int               plan_id;
    int               plan_at;
    int               plan_ev;
    int               plan_ev_id;

    task automatic drive_events();
        int s;
        s = cyc % HIST;
        walk_done     = 0;
        sq_data_valid = 0;
        sq_data_idx   = $urandom;
        if (!rst && ev_rate > 0) begin
            walk_done = ($urandom % 100) < ev_rate;
            if (($urandom % 100) < 3 * ev_rate) sq_head = (sq_head + 1) % (2 * SQ_DEPTH);
            if (($urandom % 100) < 2 * ev_rate) begin
                sq_data_valid = 1;
                sq_data_idx = (stores.size() > 0) ? stores[$urandom%stores.size()].ptr : $urandom;
            end
        end
        if (plan_ev == NOW_LEFT && cyc == plan_at - 1) sq_head = plan_ev_id;
        if (cyc == plan_at) begin
            case (plan_ev)
                NOW_WALK: walk_done = 1;
                NOW_LEFT: sq_head = (plan_ev_id + 1) % (2 * SQ_DEPTH);
                NOW_DATA: begin
                    sq_data_valid = 1;
                    sq_data_idx   = plan_ev_id % SQ_DEPTH;
                end
                default: ;
            endcase
        end
        sq_head_ptr   = sq_head;
        h_walk[s]     = walk_done;
        h_left_v[s]   = (sq_head_ptr != head_prev);
        h_left_ptr[s] = head_prev;
        h_data_v[s]   = sq_data_valid;
        h_data_idx[s] = sq_data_idx;
        head_prev     = rst ? 0 : sq_head_ptr;
    endtask
    int               wrap_rate;
    int               wrap_at;
    int               wrap_kind;
    int               wrap_bucket;

    task automatic drive_epochs();
        int s;
        s = cyc % HIST;
        for (int b = 0; b < NB; b++) begin
            snoop_epochs[b*EPOCH_W+:EPOCH_W] = $urandom;
        end
        fill_epoch = $urandom;
        rpl_epoch  = $urandom;
        snoop_wrap = 0;
        fill_wrap  = 0;
        rpl_wrap   = 0;
        seq_wrap   = 0;
        if (wrap_rate > 0) begin
            for (int b = 0; b < NB; b++) snoop_wrap[b] = ($urandom % 100) < wrap_rate;
            fill_wrap = ($urandom % 100) < wrap_rate;
            rpl_wrap  = ($urandom % 100) < wrap_rate;
            seq_wrap  = ($urandom % 100) < wrap_rate;
        end
        if (wrap_at == cyc) begin
            case (wrap_kind)
                0:       snoop_wrap[wrap_bucket] = 1;
                1:       fill_wrap = 1;
                2:       rpl_wrap = 1;
                3:       seq_wrap = 1;
                default: ;
            endcase
        end
        for (int b = 0; b < NB; b++) h_snoop[s][b] = snoop_epochs[b*EPOCH_W+:EPOCH_W];
        h_fill[s]  = fill_epoch;
        h_rpl[s]   = rpl_epoch;
        h_swrap[s] = snoop_wrap;
        h_fwrap[s] = fill_wrap;
        h_rwrap[s] = rpl_wrap;
        h_qwrap[s] = seq_wrap;
    endtask

    // ========================================================================
    // Memory-side responses, one and two cycles after the requests
    // ========================================================================
    bit        tlb_q_v;
    bit [63:0] tlb_q_va;
    bit        l1_q1_v;
    bit [11:0] l1_q1_off;
    bit        l1_q2_v;
    bit [47:0] l1_q2_pa;
    bit        sq_q_v;
    bit [41:0] sq_q_line;
    bit [63:0] sq_q_mask;
    int        sq_q_off;
    int        sq_q_pos;
    bit        sb_q_v;
    bit [41:0] sb_q_line;
    bit [ 2:0] sb_q_dw;

    task automatic drive_responses();
        bit [51:0] vpn;
        // DTLB
        vpn              = tlb_q_va[63:12];
        m_tlb_resp_hit   = tlb_q_v && !tlb_miss.exists(vpn);
        m_tlb_resp_paddr = map_pa(tlb_q_va);
        m_tlb_resp_fault = tlb_fault.exists(vpn) ? tlb_fault[vpn] : `NB_TLB_OK;
        m_tlb_resp_io    = tlb_io.exists(vpn);
        if (!m_tlb_resp_hit) begin
            m_tlb_resp_paddr = $urandom;
            m_tlb_resp_fault = $urandom;
            m_tlb_resp_io    = $urandom;
        end

        // L1D
        m_l1_resp_valid = l1_q2_v;
        m_l1_resp_code  = `NB_RESP_HIT;
        m_l1_resp_mshr  = $urandom;
        for (int i = 0; i < 16; i++) begin
            bit [47:0] pa;
            pa                     = {l1_q2_pa[47:3], 3'b000} + i;
            m_l1_resp_data[8*i+:8] = (pa[47:6] == l1_q2_pa[47:6]) ? mem_byte(pa) : $urandom;
        end
        if (l1_q2_v && l1_miss.exists(l1_q2_pa[47:6])) begin
            m_l1_resp_code = `NB_RESP_MISS;
            m_l1_resp_mshr = l1_miss[l1_q2_pa[47:6]];
            m_l1_resp_data = {4{$urandom}};
        end else if (l1_q2_v && l1_retry.exists(l1_q2_pa[47:6])) begin
            m_l1_resp_code = `NB_RESP_RETRY;
            m_l1_resp_data = {4{$urandom}};
        end else if (!l1_q2_v) begin
            m_l1_resp_code = $urandom;
            m_l1_resp_data = {4{$urandom}};
        end

        // store queue
        srch_fwd        = 0;
        srch_wait       = 0;
        srch_wait_ptr   = $urandom;
        srch_wait_data  = 0;
        srch_unres      = 0;
        srch_unres_ssit = $urandom;
        srch_bound      = $urandom;
        srch_data       = {$urandom, $urandom};
        if (sq_q_v) begin
            bit        fwd;
            bit [63:0] d;
            bit        wt;
            int        wptr;
            bit        wdata;
            bit        unres;
            int        ssit;
            int        bound;
            sq_rule(sq_q_line, sq_q_mask, sq_q_off, sq_q_pos, cyc, fwd, d, wt, wptr, wdata, unres,
                    ssit, bound);
            srch_fwd        = fwd;
            srch_wait       = wt;
            srch_wait_ptr   = wptr;
            srch_wait_data  = wdata;
            srch_unres      = unres;
            srch_unres_ssit = ssit;
            if (unres) srch_bound = bound;
            if (fwd) srch_data = d;
        end

        // store buffer
        sbs_mask = 0;
        sbs_data = {4{$urandom}};
        // bytes past the line end are don't-care
        if (sb_q_v) begin
            for (int i = 0; i < 16; i++) begin
                int o;
                o = sb_q_dw * 8 + i;
                if (o >= 64) begin
                    sbs_mask[i] = $urandom;
                end else if (sb_mask.exists(sb_q_line) && sb_mask[sb_q_line][o]) begin
                    sbs_mask[i]      = 1;
                    sbs_data[8*i+:8] = sb_byte[{sb_q_line, 6'(o)}];
                end
            end
        end
    endtask

    task automatic capture_requests();
        // L1D request to response pipeline
        l1_q2_v   = l1_q1_v && !m_l1_tag_kill;
        l1_q2_pa  = {m_l1_tag_ppn, l1_q1_off};
        l1_q1_v   = m_l1_req_valid;
        l1_q1_off = m_l1_req_offset;
        tlb_q_v   = m_tlb_req_valid;
        tlb_q_va  = m_tlb_req_vaddr;
        sq_q_v    = srch_valid;
        sq_q_line = srch_line;
        sq_q_mask = srch_mask;
        sq_q_off  = srch_off;
        sq_q_pos  = srch_sq_pos;
        sb_q_v    = sbs_valid;
        sb_q_line = sbs_line;
        sb_q_dw   = sbs_dw;
    endtask

    // entry read by the pipe in L0, and the predicted-store level check
    task automatic drive_reads();
        l0_size       = lq[l0_idx].size;
        l0_signed     = lq[l0_idx].sign_ext;
        l0_op         = lq[l0_idx].op;
        l0_sq_pos     = lq[l0_idx].sq_pos;
        l0_pred_valid = lq[l0_idx].pred_valid;
        l0_pred_sq    = lq[l0_idx].pred_sq;
        pred_pending  = pend.exists(int'(pred_ptr));
    endtask

    // ========================================================================
    // Stimulus
    // ========================================================================
    typedef struct {
        bit [63:0] base;
        bit [63:0] offset;
        int        size;
        bit        sign_ext;
        bit [2:0]  op;
        int        sq_pos;
        bit        pred_valid;
        int        pred_sq;
        int        gap;
    } req_t;

    req_t       issue_q       [$];
    int         rei_q         [$];
    bit   [7:0] next_tag;
    int         next_lq;
    int         flush_cycle;
    bit   [7:0] flush_tag_set;
    int         flush_rate;
    bit         rst_prev;
    bit         rst_next;

    function automatic bit [7:0] age(bit [7:0] t);
        return t - head_tag;
    endfunction

    task automatic error(string msg);
        errors++;
        $display("ERROR cycle %0d: %s", cyc, msg);
    endtask

    task automatic drive_stimulus();
        rei_valid   = 0;
        s_ld_valid  = 0;
        flush_valid = 0;
        rei_idx     = $urandom;
        rei_tag     = $urandom;
        rei_va      = {$urandom, $urandom};
        rei_size    = $urandom;
        rei_signed  = $urandom;
        rei_op      = $urandom;
        rei_sq_pos  = $urandom;
        s_ld_tag    = $urandom;
        s_ld_lq_idx = $urandom % LQ_DEPTH;
        s_ld_base   = {$urandom, $urandom};
        s_ld_offset = {$urandom, $urandom};
        if (rst) return;
        if (rei_q.size() > 0) begin
            int e;
            e          = rei_q[0];
            rei_valid  = 1;
            rei_idx    = e;
            rei_tag    = lq[e].tag;
            rei_va     = lq[e].va;
            rei_size   = lq[e].size;
            rei_signed = lq[e].sign_ext;
            rei_op     = lq[e].op;
            rei_sq_pos = lq[e].sq_pos;
        end
        if (flush_cycle == cyc) begin
            flush_valid = 1;
            flush_tag   = flush_tag_set;
        end else if (flush_rate > 0 && ($urandom % 1000) < flush_rate && flight.size() > 0) begin
            flush_valid = 1;
            flush_tag   = flight[$urandom%flight.size()].tag;
        end
    endtask

    task automatic drive_issue();
        if (rst || rei_valid || issue_q.size() == 0) return;
        if (issue_q[0].gap > 0) begin
            issue_q[0].gap--;
            return;
        end
        if (s_ld_ready !== 1'b1) return;
        s_ld_valid             = 1;
        s_ld_tag               = next_tag;
        s_ld_lq_idx            = next_lq;
        s_ld_base              = issue_q[0].base;
        s_ld_offset            = issue_q[0].offset;
        lq[next_lq].tag        = next_tag;
        lq[next_lq].size       = issue_q[0].size;
        lq[next_lq].sign_ext   = issue_q[0].sign_ext;
        lq[next_lq].op         = issue_q[0].op;
        lq[next_lq].sq_pos     = issue_q[0].sq_pos;
        lq[next_lq].pred_valid = issue_q[0].pred_valid;
        lq[next_lq].pred_sq    = issue_q[0].pred_sq;
        lq[next_lq].parked     = 0;
    endtask

    // ========================================================================
    // Per-cycle check
    // ========================================================================
    task automatic start_inst(int e, bit [63:0] va);
        inst_t x;
        x.tag        = lq[e].tag;
        x.lq         = e;
        x.va         = va;
        x.size       = lq[e].size;
        x.sign_ext   = lq[e].sign_ext;
        x.op         = lq[e].op;
        x.sq_pos     = lq[e].sq_pos;
        x.pred_valid = lq[e].pred_valid;
        x.pred_sq    = lq[e].pred_sq;
        x.t0         = cyc;
        x.flushed    = 0;
        x.flush_at   = 0;
        lq[e].va     = va;
        if (plan_kind != NOW_NONE) begin
            plan_ev    = plan_kind;
            plan_at    = cyc + plan_delay;
            plan_ev_id = plan_id;
            plan_kind  = NOW_NONE;
        end
        if (late_store >= 0) begin
            stores[late_store].resolve_at = cyc + late_delay;
            late_store = -1;
        end
        predict(x);
        flight.push_back(x);
    endtask

    task automatic check_cycle();
        bit        exp_l1;
        bit [63:0] exp_l1_va;
        bit        exp_wake;
        bit [ 7:0] exp_wake_tag;
        bit        exp_ready;
        bit        exp_accept;
        int        fin;
        bit        split_prev;
        bit        exp_kill;

        // reset: everything idle, ready low one more cycle
        if (rst) begin
            if (s_ld_ready || rei_accept || m_ld_wake_valid || m_ld_wb_valid || m_ld_cancel ||
                m_tlb_req_valid || m_l1_req_valid || srch_valid || sbs_valid || wr_valid ||
                fault_valid || cnt_fwd_sq || cnt_fwd_sb)
                error("output active in reset");
            flight.delete();
            rst_prev = 1;
            return;
        end

        // new ops in L0
        if (rei_valid && rei_accept) begin
            start_inst(rei_q[0], rei_va);
            void'(rei_q.pop_front());
            st_reissue++;
        end else if (s_ld_valid && s_ld_ready) begin
            start_inst(next_lq, s_ld_base + s_ld_offset);
            void'(issue_q.pop_front());
            next_tag = next_tag + 1;
            next_lq  = (next_lq + 1) % LQ_DEPTH;
        end

        // flush marks
        if (flush_valid) begin
            foreach (flight[i]) begin
                if (!flight[i].flushed && age(flight[i].tag) >= age(flush_tag)) begin
                    flight[i].flushed  = 1;
                    flight[i].flush_at = cyc;
                    st_flush_stage[(cyc-flight[i].t0)>4?4 : (cyc-flight[i].t0)]++;
                end
            end
            for (int e = 0; e < LQ_DEPTH; e++) begin
                if (lq[e].parked && age(lq[e].tag) >= age(flush_tag)) lq[e].parked = 0;
            end
            begin
                int keep[$];
                foreach (rei_q[i])
                if (age(lq[rei_q[i]].tag) < age(flush_tag)) keep.push_back(rei_q[i]);
                rei_q = keep;
            end
        end

        // ready and re-issue accept
        split_prev = 0;
        exp_accept = 1;
        foreach (flight[i]) begin
            if (flight[i].t0 == cyc - 1 && flight[i].split) begin
                split_prev = 1;
                if (!(flight[i].flushed && flight[i].flush_at == flight[i].t0)) exp_accept = 0;
            end
        end
        exp_ready = !rst_prev && !split_prev && !rei_valid;
        if (s_ld_ready !== exp_ready)
            error($sformatf("s_ld_ready %b expected %b", s_ld_ready, exp_ready));
        if (rei_accept !== exp_accept)
            error($sformatf("rei_accept %b expected %b", rei_accept, exp_accept));
        rst_prev     = 0;

        // L1 requests and wakeup
        exp_l1       = 0;
        exp_l1_va    = 0;
        exp_wake     = 0;
        exp_wake_tag = 0;
        foreach (flight[i]) begin
            inst_t x;
            x = flight[i];
            if (x.t0 + 1 == cyc && !(x.flushed && x.flush_at == x.t0)) begin
                exp_l1       = 1;
                exp_l1_va    = x.va;
                exp_wake     = x.wake;
                exp_wake_tag = x.tag;
            end else if (x.split && x.t0 + 2 == cyc && !(x.flushed && x.flush_at <= x.t0 + 1)) begin
                exp_l1    = 1;
                exp_l1_va = x.va_hi;
            end
        end
        if (m_tlb_req_valid !== exp_l1 || m_l1_req_valid !== exp_l1)
            error($sformatf("L1 requests %b %b expected %b", m_tlb_req_valid, m_l1_req_valid, exp_l1
                  ));
        if (exp_l1 && (m_tlb_req_vaddr !== exp_l1_va || m_l1_req_offset !== exp_l1_va[11:0]))
            error($sformatf("L1 request address %h expected %h", m_tlb_req_vaddr, exp_l1_va));
        if (m_ld_wake_valid !== exp_wake || (exp_wake && m_ld_wake_tag !== exp_wake_tag))
            error($sformatf(
                  "wakeup %b tag %h expected %b tag %h",
                  m_ld_wake_valid,
                  m_ld_wake_tag,
                  exp_wake,
                  exp_wake_tag
                  ));

        // tag and kill in L2
        exp_kill = 0;
        foreach (flight[i]) begin
            inst_t        x;
            int           half;
            bit           present;
            bit    [63:0] half_va;
            x    = flight[i];
            half = -1;
            if (x.t0 + 2 == cyc) half = 0;
            else if (x.split && x.t0 + 3 == cyc) half = 1;
            if (half >= 0) begin
                half_va = half ? x.va_hi : x.va;
                // a request went out in L1 unless the op was flushed before that cycle
                present = !(x.flushed && x.flush_at < cyc - 1);
                exp_kill = present && ((x.flushed && x.flush_at <= cyc) || !m_tlb_resp_hit ||
                                       m_tlb_resp_fault != `NB_TLB_OK || m_tlb_resp_io ||
                                       noncanon(half_va) || x.op == `NB_OP_LR);
            end
        end
        if (m_l1_tag_kill !== exp_kill)
            error($sformatf("L1D kill %b expected %b", m_l1_tag_kill, exp_kill));

        // results in L3
        fin = -1;
        foreach (flight[i]) begin
            if (flight[i].t0 + 3 + flight[i].split == cyc) fin = i;
        end
        if (fin < 0) begin
            if (m_ld_wb_valid || m_ld_cancel || wr_valid || fault_valid || cnt_fwd_sq || cnt_fwd_sb)
                error("result with no load in L3");
        end else begin
            inst_t x;
            x = flight[fin];
            if (x.flushed) begin
                bit xc;
                xc = x.wake && x.flush_at > x.t0;
                if (m_ld_wb_valid || wr_valid || fault_valid || cnt_fwd_sq || cnt_fwd_sb)
                    error($sformatf("flushed load %h wrote a result", x.tag));
                if (m_ld_cancel !== xc || (xc && m_ld_wb_tag !== x.tag))
                    error($sformatf("flushed load %h cancel %b expected %b", x.tag, m_ld_cancel, xc
                          ));
            end else begin
                check_result(x);
            end
            flight.delete(fin);
        end
    endtask

    task automatic check_result(inst_t x);
        bit                done;
        bit                xwrap;
        int                s1;
        int                s2;
        bit [BUCKET_W-1:0] b0;
        bit [BUCKET_W-1:0] b1;
        done = x.exp_fault || x.exp_wake == `NB_WAKE_NONE;
        if (wr_valid !== 1'b1 || wr_idx !== x.lq) begin
            error($sformatf("load %h: no entry write", x.tag));
            return;
        end
        if (wr_done !== done || wr_fault !== x.exp_fault || wr_wake !== x.exp_wake)
            error($sformatf(
                  "load %h va %h: done %b fault %b wake %0d expected %b %b %0d",
                  x.tag,
                  x.va,
                  wr_done,
                  wr_fault,
                  wr_wake,
                  done,
                  x.exp_fault,
                  x.exp_wake
                  ));
        if (!done && x.exp_wake != `NB_WAKE_TLB && x.exp_wake != `NB_WAKE_HEAD &&
            x.exp_wake != `NB_WAKE_L1_RETRY && wr_wake_id !== SQ_PTR_W'(x.exp_id))
            error($sformatf("load %h: wake id %0d expected %0d", x.tag, wr_wake_id, x.exp_id));
        if (!done && x.exp_wake == `NB_WAKE_STORE && wr_wake_data !== x.exp_wdata)
            error($sformatf("load %h: wake data %b expected %b", x.tag, wr_wake_data, x.exp_wdata));
        // a first-half wait ends at once only on an event in its own L3 cycle
        begin
            int s;
            s = (x.t0 + 3) % HIST;
            case (x.now_kind)
                NOW_WALK: x.exp_now = h_walk[s];
                NOW_LEFT: x.exp_now = h_left_v[s] && (h_left_ptr[s] == SQ_PTR_W'(x.now_id));
                NOW_DATA: x.exp_now = h_data_v[s] && (h_data_idx[s] == (x.now_id % SQ_DEPTH));
                default:  x.exp_now = 0;
            endcase
        end
        if (!done && (x.exp_wake == `NB_WAKE_STORE || x.exp_wake == `NB_WAKE_TLB) &&
            x.now_kind != NOW_NONE) begin
            if (x.exp_now) st_split_now++;
            else st_split_park++;
        end
        if (!done && (x.exp_wake == `NB_WAKE_STORE || x.exp_wake == `NB_WAKE_TLB) && wr_wake_now !== x.exp_now)
            error($sformatf("load %h: wake now %b expected %b", x.tag, wr_wake_now, x.exp_now));
        if (wr_va !== x.va || wr_split !== x.split)
            error($sformatf("load %h: va %h split %b", x.tag, wr_va, wr_split));
        if (x.exp_pa_known && !x.exp_fault && (wr_pa !== x.exp_pa || wr_pa_hi !== x.exp_pa_hi[47:6]))
            error($sformatf(
                  "load %h: pa %h/%h expected %h/%h",
                  x.tag,
                  wr_pa,
                  wr_pa_hi,
                  x.exp_pa,
                  x.exp_pa_hi[47:6]
                  ));
        if (x.exp_pa_known && !x.exp_fault && wr_io !== x.exp_io)
            error($sformatf("load %h: io %b", x.tag, wr_io));
        if (x.exp_pa_known && !x.exp_fault &&
            (wr_gran0 !== x.exp_gran0 || wr_gran1_en !== x.exp_gran1_en ||
             (x.exp_gran1_en && wr_gran1 !== x.exp_gran1)))
            error($sformatf(
                  "load %h va %h: granules %h %h/%b expected %h %h/%b",
                  x.tag,
                  x.va,
                  wr_gran0,
                  wr_gran1,
                  wr_gran1_en,
                  x.exp_gran0,
                  x.exp_gran1,
                  x.exp_gran1_en
                  ));
        if (x.exp_pa_known && !x.exp_fault && x.exp_gran1_en) st_gran1++;

        // tags of both granules as the load queue takes them from pa and pa_hi
        if (x.exp_pa_known && !x.exp_fault &&
            (wr_pa[3+GIDX_W+:GTAG_W] !== x.exp_gaddr0[GIDX_W+:GTAG_W] ||
             (x.exp_gran1_en && wr_pa_hi[GIDX_W-3+:GTAG_W] !== x.exp_gaddr1[GIDX_W+:GTAG_W])))
            error($sformatf("load %h va %h: granule tags %h %h expected %h %h", x.tag, x.va, wr_pa[3+GIDX_W+:GTAG_W],
                            wr_pa_hi[GIDX_W-3+:GTAG_W], x.exp_gaddr0[GIDX_W+:GTAG_W],
                            x.exp_gaddr1[GIDX_W+:GTAG_W]));

        // stamps and wrap
        b0    = bucket_of(x.va);
        b1    = x.split ? bucket_of(x.va_hi) : b0;
        s1    = (x.t0 + 1) % HIST;
        s2    = (x.t0 + 2) % HIST;
        xwrap = 0;
        for (int c = x.t0 + 1; c <= x.t0 + 3 + x.split; c++) begin
            int s;
            s = c % HIST;
            xwrap |= h_swrap[s][b0] | h_fwrap[s] | h_rwrap[s] | h_qwrap[s];
            if (x.split && c >= x.t0 + 2) xwrap |= h_swrap[s][b1];
        end
        if (wr_bucket0 !== b0 || wr_bucket1 !== b1 || wr_snoop0 !== h_snoop[s1][b0] ||
            wr_snoop1 !== (x.split ? h_snoop[s2][b1] : h_snoop[s1][b0]) ||
            wr_fill !== h_fill[s1] || wr_rpl !== h_rpl[s1])
            error($sformatf(
                  "load %h: stamps %0d/%0d %h/%h %h %h",
                  x.tag,
                  wr_bucket0,
                  wr_bucket1,
                  wr_snoop0,
                  wr_snoop1,
                  wr_fill,
                  wr_rpl
                  ));
        if (wr_wrapped !== xwrap)
            error($sformatf("load %h: wrapped %b expected %b", x.tag, wr_wrapped, xwrap));
        if (xwrap) st_wrapped++;
        else st_nowrap++;

        // writeback, cancel and fault
        if (done) begin
            if (m_ld_wb_valid !== 1'b1 || m_ld_cancel !== 1'b0 || m_ld_wb_tag !== x.tag ||
                m_ld_wb_fault !== x.exp_fault)
                error($sformatf(
                      "load %h: wb %b cancel %b tag %h fault %b",
                      x.tag,
                      m_ld_wb_valid,
                      m_ld_cancel,
                      m_ld_wb_tag,
                      m_ld_wb_fault
                      ));
        end else begin
            if (m_ld_wb_valid !== 1'b0 || m_ld_cancel !== 1'b1 || m_ld_wb_tag !== x.tag)
                error($sformatf(
                      "load %h: wb %b cancel %b tag %h, expected cancel",
                      x.tag,
                      m_ld_wb_valid,
                      m_ld_cancel,
                      m_ld_wb_tag
                      ));
        end
        if (x.exp_fault) begin
            st_fault++;
            if (fault_valid !== 1'b1 || fault_tag !== x.tag || fault_cause !== x.exp_cause ||
                fault_vaddr !== x.exp_fva)
                error($sformatf(
                      "load %h: fault %b cause %0d va %h expected cause %0d va %h",
                      x.tag,
                      fault_valid,
                      fault_cause,
                      fault_vaddr,
                      x.exp_cause,
                      x.exp_fva
                      ));
        end else if (fault_valid !== 1'b0) begin
            error($sformatf("load %h: unexpected fault", x.tag));
        end
        if (done && !x.exp_fault) begin
            st_wb++;
            if (x.split) st_split++;
            if (m_ld_wb_data !== x.exp_value || wr_value !== x.exp_value)
                error($sformatf(
                      "load %h va %h size %0d signed %b: data %h expected %h",
                      x.tag,
                      x.va,
                      x.size,
                      x.sign_ext,
                      m_ld_wb_data,
                      x.exp_value
                      ));
            if (cnt_fwd_sq !== x.exp_fwd || cnt_fwd_sb !== x.exp_sb)
                error($sformatf(
                      "load %h: counters %b %b expected %b %b",
                      x.tag,
                      cnt_fwd_sq,
                      cnt_fwd_sb,
                      x.exp_fwd,
                      x.exp_sb
                      ));
            if (wr_unres !== x.exp_unres)
                error($sformatf("load %h: unres %b expected %b", x.tag, wr_unres, x.exp_unres));
            if (wr_bound !== SQ_PTR_W'(x.exp_bound))
                error($sformatf("load %h: bound %0d expected %0d", x.tag, wr_bound, x.exp_bound));
            if (x.exp_unres) st_bound++;
            if (x.exp_fwd) st_fwd_sq++;
            if (x.exp_sb) st_fwd_sb++;
        end else if (cnt_fwd_sq || cnt_fwd_sb) begin
            error($sformatf("load %h: counter without completion", x.tag));
        end
        if (!done) begin
            st_park[x.exp_wake]++;
            if (wr_wake_now) st_now++;
            st_cancel++;
            lq[x.lq].parked = (x.exp_wake != `NB_WAKE_HEAD);
            lq[x.lq].cause  = x.exp_wake;
        end
    endtask

    // ========================================================================
    // Cycle loop
    // ========================================================================
    task automatic tick();
        @(posedge clk);
        cyc++;
        #1;
        rst = rst_next;
        drive_epochs();
        drive_events();
        drive_responses();
        drive_stimulus();
        #1;
        drive_reads();
        #1;
        drive_issue();
        #1;
        drive_reads();
        #1;
        check_cycle();
        capture_requests();
    endtask

    task automatic drain();
        int n;
        n = 0;
        while ((flight.size() > 0 || issue_q.size() > 0 || rei_q.size() > 0) && n < 2000) begin
            tick();
            n++;
        end
        repeat (4) tick();
        if (n >= 2000) error("drain timed out");
    endtask

    task automatic clear_env();
        tlb_miss.delete();
        tlb_fault.delete();
        tlb_io.delete();
        l1_miss.delete();
        l1_retry.delete();
        mem_wr.delete();
        sb_mask.delete();
        sb_byte.delete();
        pend.delete();
        stores.delete();
        wrap_rate  = 0;
        wrap_at    = -1;
        flush_rate = 0;
        late_store = -1;
        ev_rate    = 0;
        plan_kind  = NOW_NONE;
        plan_ev    = NOW_NONE;
        plan_at    = -1;
        sq_head    = 100;
    endtask

    task automatic load(bit [63:0] va, int size, bit sign_ext, bit [2:0] op = `NB_OP_LOAD,
                        int sq_pos = 40, bit pred_valid = 0, int pred_sq = 0, int gap = 0);
        req_t        r;
        bit   [63:0] off;
        off          = $urandom % 4096;
        r.base       = va - off;
        r.offset     = off;
        r.size       = size;
        r.sign_ext   = sign_ext;
        r.op         = op;
        r.sq_pos     = sq_pos;
        r.pred_valid = pred_valid;
        r.pred_sq    = pred_sq;
        r.gap        = gap;
        issue_q.push_back(r);
    endtask

    task automatic add_store(int ptr, bit [47:0] pa, int nbytes, bit resolved = 1, bit has_data = 1,
                             bit plain = 1);
        st_t s;
        s.ptr      = ptr;
        s.pa       = pa;
        s.nbytes   = nbytes;
        s.resolved = resolved;
        s.resolve_at = -1;
        s.has_data = has_data;
        s.plain    = plain;
        s.data     = {$urandom, $urandom};
        stores.push_back(s);
    endtask

    task automatic add_sb(bit [47:0] pa, int nbytes);
        for (int i = 0; i < nbytes; i++) begin
            bit [47:0] p;
            p = pa + i;
            if (!sb_mask.exists(p[47:6])) sb_mask[p[47:6]] = 0;
            sb_mask[p[47:6]][p[5:0]] = 1;
            sb_byte[p]               = $urandom;
        end
    endtask

    task automatic reset_stats();
        st_wb      = 0;
        st_fault   = 0;
        st_cancel  = 0;
        st_split   = 0;
        st_fwd_sq  = 0;
        st_fwd_sb  = 0;
        st_wrapped = 0;
        st_nowrap  = 0;
        st_now     = 0;
        st_split_now  = 0;
        st_split_park = 0;
        st_reissue = 0;
        st_bound   = 0;
        st_gran1   = 0;
        st_bound_first = 0;
        foreach (st_park[i]) st_park[i] = 0;
        foreach (st_flush_stage[i]) st_flush_stage[i] = 0;
    endtask

    task automatic report(string name);
        $display(
            "%s wb %0d fault %0d cancel %0d split %0d fwd %0d/%0d reissue %0d now %0d wrapped %0d/%0d",
            name, st_wb, st_fault, st_cancel, st_split, st_fwd_sq, st_fwd_sb, st_reissue, st_now,
            st_wrapped, st_nowrap);
        $display(
            "         parks tlb %0d head %0d pred %0d store %0d miss %0d retry %0d, flushed L0-L3 %0d %0d %0d %0d",
            st_park[`NB_WAKE_TLB], st_park[`NB_WAKE_HEAD], st_park[`NB_WAKE_PRED],
            st_park[`NB_WAKE_STORE], st_park[`NB_WAKE_L1_MISS], st_park[`NB_WAKE_L1_RETRY],
            st_flush_stage[0], st_flush_stage[1], st_flush_stage[2], st_flush_stage[3]);
    endtask

    task automatic expect_stat(string what, int got, int min);
        if (got < min) error($sformatf("%s: %0d seen, expected at least %0d", what, got, min));
    endtask

    // queue every parked entry for re-issue
    task automatic reissue_parked();
        for (int e = 0; e < LQ_DEPTH; e++) begin
            if (lq[e].parked) begin
                lq[e].parked = 0;
                rei_q.push_back(e);
            end
        end
    endtask

    // ========================================================================
    // Tests
    // ========================================================================
    localparam bit [63:0] PAGE_A = 64'h0000_0000_1234_5000;
    localparam bit [63:0] PAGE_B = 64'h0000_0000_1234_6000;
    localparam bit [63:0] PAGE_C = 64'h0000_0000_2000_0000;
    localparam bit [63:0] PAGE_D = 64'h0000_0000_3000_0000;

    task automatic t_sizes();
        reset_stats();
        clear_env();
        for (int sz = 0; sz < 4; sz++) begin
            for (int sg = 0; sg < 2; sg++) begin
                for (int n = 0; n < 16; n++) begin
                    bit [63:0] va;
                    va = PAGE_A + (($urandom % 4096) & ~((1 << sz) - 1));
                    if (va[5:0] + (1 << sz) > 64) va = va - 8;
                    load(va, sz, sg);
                end
            end
        end
        // every sign-bit value at every size
        for (int sz = 0; sz < 3; sz++) begin
            for (int n = 0; n < 8; n++) begin
                bit [63:0] va;
                bit [47:0] pa;
                va                   = PAGE_A + 64'h100 + n * 8;
                pa                   = map_pa(va);
                mem_wr[pa+(1<<sz)-1] = (n % 2) ? 8'h80 : 8'h7f;
                load(va, sz, 1);
                load(va, sz, 0);
            end
        end
        drain();
        report("sizes");
        expect_stat("sizes: writebacks", st_wb, 160);
        expect_stat("sizes: no park", 1, st_cancel + 1);
    endtask

    task automatic t_forward();
        bit [47:0] pa;
        reset_stats();
        clear_env();
        pa = map_pa(PAGE_B + 64'h200);
        // covering older store forwards, a younger one is ignored
        add_store(3, pa, 8);
        add_store(50, pa, 8);
        load(PAGE_B + 64'h200, 3, 0, `NB_OP_LOAD, 40);
        load(PAGE_B + 64'h202, 1, 1, `NB_OP_LOAD, 40);
        load(PAGE_B + 64'h204, 2, 1, `NB_OP_LOAD, 40);
        // youngest of two older overlapping stores wins
        add_store(10, pa + 64'h40, 4);
        add_store(12, pa + 64'h40, 8);
        load(PAGE_B + 64'h240, 2, 0, `NB_OP_LOAD, 40);
        // partial overlap waits, missing data waits on data
        add_store(14, pa + 64'h80, 4);
        load(PAGE_B + 64'h280, 3, 0, `NB_OP_LOAD, 40);
        add_store(15, pa + 64'hc0, 8, 1, 0);
        load(PAGE_B + 64'hc4 + 64'h200, 1, 0, `NB_OP_LOAD, 40);
        add_store(16, pa + 64'h100, 8, 1, 1, 0);
        load(PAGE_B + 64'h300, 2, 0, `NB_OP_LOAD, 40);
        // unresolved older store flags the load
        add_store(5, pa + 64'h800, 8, 0);
        load(PAGE_B + 64'h600, 3, 0, `NB_OP_LOAD, 40);
        // store buffer bytes merge under the L1D data
        add_sb(map_pa(PAGE_B + 64'h403), 3);
        load(PAGE_B + 64'h400, 3, 1, `NB_OP_LOAD, 40);
        load(PAGE_B + 64'h404, 2, 1, `NB_OP_LOAD, 40);
        load(PAGE_B + 64'h405, 0, 1, `NB_OP_LOAD, 40);
        add_sb(map_pa(PAGE_B + 64'h47c), 4);
        load(PAGE_B + 64'h47c, 2, 0, `NB_OP_LOAD, 40);
        // bytes wholly from the SQ need no L1D hit, bytes from the SB still do
        l1_miss[line_of(PAGE_B+64'h200)]  = 5;
        l1_retry[line_of(PAGE_B+64'h440)] = 1;
        drain();
        report("forward");
        expect_stat("forward: SQ forwarding", st_fwd_sq, 4);
        expect_stat("forward: SB bytes", st_fwd_sb, 3);
        expect_stat("forward: store waits", st_park[`NB_WAKE_STORE], 3);
    endtask

    task automatic t_split();
        reset_stats();
        clear_env();
        // across lines in one page, every size and offset
        for (int sz = 1; sz < 4; sz++) begin
            for (int o = 64 - (1 << sz) + 1; o < 64; o++) begin
                load(PAGE_A + 64'h380 + o, sz, 1);
                load(PAGE_A + 64'h3c0 + o, sz, 0);
            end
        end
        // across pages
        load(PAGE_A + 64'hffd, 3, 1);
        load(PAGE_A + 64'hfff, 1, 1);
        // back to back with aligned loads
        for (int n = 0; n < 10; n++) begin
            load(PAGE_A + 64'h7c0 + 61, 2, n % 2);
            load(PAGE_A + 64'h7c0 + 8 * n, 3, 0);
        end
        // halves forwarded from stores and the store buffer
        add_store(7, map_pa(PAGE_A + 64'h900), 2);
        load(PAGE_A + 64'h8fe, 2, 0, `NB_OP_LOAD, 20);
        add_store(8, map_pa(PAGE_A + 64'h9fc), 4);
        load(PAGE_A + 64'h9fc, 3, 0, `NB_OP_LOAD, 20);
        add_sb(map_pa(PAGE_A + 64'hafe), 4);
        load(PAGE_A + 64'hafb, 3, 1, `NB_OP_LOAD, 20);
        drain();
        report("split");
        expect_stat("split: completions", st_split, 37);
    endtask

    task automatic t_park();
        reset_stats();
        clear_env();
        tlb_miss[PAGE_C[63:12]]          = 1;
        tlb_fault[PAGE_D[63:12]]         = `NB_TLB_PAGE;
        tlb_fault[PAGE_D[63:12]+1]       = `NB_TLB_ACCESS;
        tlb_io[PAGE_B[63:12]]            = 1;
        l1_miss[line_of(PAGE_A+64'h40)]  = 9;
        l1_retry[line_of(PAGE_A+64'h80)] = 1;
        pend[21]                         = 1;
        // each cause alone
        load(PAGE_C + 64'h10, 3, 0);
        load(PAGE_D + 64'h10, 2, 1);
        load(PAGE_D + 64'h1010, 2, 1);
        load(PAGE_B + 64'h10, 3, 0);
        load(PAGE_A + 64'h48, 3, 0);
        load(PAGE_A + 64'h88, 1, 0);
        load(PAGE_A + 64'h20, 3, 0, `NB_OP_LOAD, 40, 1, 21);
        load(PAGE_A + 64'h20, 3, 0, `NB_OP_LOAD, 40, 1, 22);
        load(PAGE_A + 64'h28, 3, 0, `NB_OP_LR);
        load(PAGE_A + 64'h2c, 3, 0, `NB_OP_LR);
        load(64'h8000_0000_0000_0000, 3, 0);
        // priority: fault over miss, miss over head, head over pred
        load(PAGE_D + 64'h40, 3, 0);
        load(PAGE_C + 64'h28, 3, 0, `NB_OP_LR);
        load(PAGE_B + 64'h20, 3, 0, `NB_OP_LOAD, 40, 1, 21);
        add_store(2, map_pa(PAGE_A + 64'h44), 2);
        load(PAGE_A + 64'h40, 3, 0, `NB_OP_LOAD, 40, 1, 21);
        load(PAGE_A + 64'h40, 3, 0, `NB_OP_LOAD, 40);
        // split halves parking
        load(PAGE_C - 64'h3, 3, 0);
        load(PAGE_C + 64'hffd, 3, 0);
        load(PAGE_D - 64'h3, 3, 0);
        load(PAGE_A + 64'h3e, 3, 0);
        load(PAGE_A + 64'h7e, 3, 0);
        add_store(3, map_pa(PAGE_A + 64'h13e), 2, 1, 0);
        load(PAGE_A + 64'h13c, 3, 0, `NB_OP_LOAD, 40);
        add_store(6, map_pa(PAGE_A + 64'h1fc), 4, 1, 0);
        load(PAGE_A + 64'h1fc, 3, 0, `NB_OP_LOAD, 40);
        add_store(4, map_pa(PAGE_A + 64'h180), 1);
        load(PAGE_A + 64'h17c, 3, 0, `NB_OP_LOAD, 40);
        drain();
        report("park");
        expect_stat("park: TLB", st_park[`NB_WAKE_TLB], 4);
        expect_stat("park: head", st_park[`NB_WAKE_HEAD], 3);
        expect_stat("park: pred", st_park[`NB_WAKE_PRED], 1);
        expect_stat("park: store", st_park[`NB_WAKE_STORE], 4);
        expect_stat("park: L1 miss", st_park[`NB_WAKE_L1_MISS], 2);
        expect_stat("park: L1 retry", st_park[`NB_WAKE_L1_RETRY], 1);
        expect_stat("park: faults", st_fault, 6);
        expect_stat("park: first half parked", st_split_park, 2);

        // re-issue once the conditions clear
        reset_stats();
        clear_env();
        reissue_parked();
        drain();
        report("unpark");
        expect_stat("re-issue: accepted", st_reissue, 10);
        expect_stat("re-issue: completed", st_wb, 10);
    endtask

    task automatic t_flush();
        reset_stats();
        clear_env();
        for (int st = 0; st < 4; st++) begin
            for (int sp = 0; sp < 2; sp++) begin
                bit [7:0] t;
                drain();
                t             = next_tag;
                // flush the first load once it reaches stage st
                flush_cycle   = cyc + 1 + st;
                flush_tag_set = t;
                load(sp ? PAGE_A + 64'h3d : PAGE_A + 64'h30 + 8 * st, 3, 0);
                load(PAGE_A + 64'h100, 3, 0);
                load(PAGE_A + 64'h140, 2, 1);
                drain();
            end
        end
        // a flush younger than the load in L3 leaves it alone
        flush_cycle   = cyc + 4;
        flush_tag_set = next_tag + 1;
        load(PAGE_A + 64'h100, 3, 0);
        load(PAGE_A + 64'h108, 3, 0);
        drain();
        report("flush");
        for (int s = 0; s < 4; s++)
            expect_stat($sformatf("flush in L%0d", s), st_flush_stage[s], 2);
        expect_stat("flush: survivor", st_wb, 1);
    endtask

    task automatic t_reissue();
        reset_stats();
        clear_env();
        // a re-issue presented behind a split waits a cycle
        l1_miss[line_of(PAGE_A+64'h200)] = 3;
        load(PAGE_A + 64'h200, 3, 1);
        drain();
        clear_env();
        load(PAGE_A + 64'h3fd, 3, 0);
        tick();
        while (flight.size() == 0) tick();
        reissue_parked();
        load(PAGE_A + 64'h300, 3, 0);
        load(PAGE_A + 64'h3ff, 3, 0);
        drain();
        expect_stat("re-issue: accepted", st_reissue, 1);
        // back-to-back re-issues with new issue between them
        l1_miss[line_of(PAGE_A+64'h500)] = 4;
        for (int n = 0; n < 8; n++) load(PAGE_A + 64'h500 + 8 * n, n % 4, 1);
        drain();
        clear_env();
        reissue_parked();
        for (int n = 0; n < 8; n++) load(PAGE_A + 64'h600 + 8 * n, 3, 0);
        drain();
        report("reissue");
        expect_stat("re-issue: many", st_reissue, 9);
    endtask

    task automatic t_wrap();
        reset_stats();
        clear_env();
        // every counter in L1, L2, L3 and the hold cycle of a split load
        for (int st = 1; st <= 4; st++) begin
            for (int k = 0; k < 5; k++) begin
                for (int sp = 0; sp < 2; sp++) begin
                    bit [63:0] va;
                    drain();
                    va          = sp ? PAGE_A + 64'h7fd : PAGE_A + 64'h700;
                    // the bucket of the first line, or of the second line, or
                    // the store sequence counter
                    wrap_at     = cyc + 1 + st;
                    wrap_kind   = (k == 3) ? 0 : (k == 4) ? 3 : k;
                    wrap_bucket = bucket_of(k == 3 ? va + 64'h40 : va);
                    load(va, 3, 0);
                    drain();
                    wrap_at = -1;
                end
            end
        end
        wrap_rate = 3;
        for (int n = 0; n < 60; n++) load(PAGE_A + ($urandom % 4096), $urandom % 4, $urandom);
        drain();
        // re-issued loads, single and split, stamp again on each pass
        l1_miss[line_of(PAGE_A+64'h7c0)] = 5;
        l1_miss[line_of(PAGE_A+64'h800)] = 6;
        for (int n = 0; n < 8; n++) load(PAGE_A + 64'h7c0 + 8 * n + (n % 2) * 5, 3, 0);
        drain();
        clear_env();
        wrap_rate = 10;
        reissue_parked();
        drain();
        report("wrap");
        expect_stat("wrap: flagged", st_wrapped, 40);
        expect_stat("wrap: not flagged", st_nowrap, 10);
    endtask

    // Bound distance of the address check, with the split merge: the first
    // half bypasses an unresolved store to its own line and the second half
    // forwards from a younger store.
    task automatic t_bound();
        bit [47:0] pa;
        reset_stats();
        clear_env();
        pa = map_pa(PAGE_B + 64'h800);
        for (int v = 0; v < 3; v++) begin
            drain();
            stores.delete();
            add_store(10, pa + 64'h3c, 4, 0);
            add_store(12, pa + 64'h40, 4);
            // the late store stays unresolved, resolves in the second half's
            // search, or in the first half's
            if (v > 0) begin
                late_store = 0;
                late_delay = (v == 1) ? 4 : 3;
            end
            load(PAGE_B + 64'h83c, 3, 0, `NB_OP_LOAD, 40);
            drain();
        end

        // forwarding store younger or older than the unresolved one
        stores.delete();
        add_store(20, pa + 64'h100, 8);
        add_store(17, pa + 64'h400, 8, 0);
        load(PAGE_B + 64'h900, 3, 0, `NB_OP_LOAD, 40);
        load(PAGE_B + 64'h904, 2, 0, `NB_OP_LOAD, 30);
        drain();
        stores.delete();
        add_store(14, pa + 64'h100, 8);
        add_store(17, pa + 64'h400, 8, 0);
        add_store(25, pa + 64'h480, 8, 0);
        load(PAGE_B + 64'h900, 3, 0, `NB_OP_LOAD, 40);
        drain();

        // second half alone flagged, and granules inside one line
        stores.delete();
        add_store(5, pa + 64'hbc, 4);
        add_store(3, pa + 64'h700, 8, 0);
        load(PAGE_B + 64'h8bc, 3, 0, `NB_OP_LOAD, 7);
        for (int o = 0; o < 8; o++) load(PAGE_B + 64'ha00 + o, 2, 0);
        drain();
        report("bound");
        expect_stat("bound: flagged completions", st_bound, 7);
        expect_stat("bound: second granule", st_gran1, 6);
    endtask

    // The first half of a split waits on a store or misses the DTLB, and the
    // event that ends the wait comes in that half's L3 cycle, a cycle later
    // (the entry sees it itself), or not at all.
    task automatic t_split_wake();
        reset_stats();
        clear_env();
        tlb_miss[PAGE_C[63:12]] = 1;
        for (int kind = NOW_WALK; kind <= NOW_DATA; kind++) begin
            for (int d = 2; d <= 5; d++) begin
                drain();
                stores.delete();
                if (kind == NOW_DATA) add_store(6, map_pa(PAGE_A + 64'h13c), 4, 1, 0);
                else add_store(6, map_pa(PAGE_A + 64'h13e), 2);
                plan_kind  = kind;
                plan_delay = d;
                plan_id    = 6;
                if (kind == NOW_WALK) load(PAGE_C + 64'hffd, 3, 0);
                else load(PAGE_A + 64'h13c, 3, 0, `NB_OP_LOAD, 40);
                drain();
            end
        end
        report("split wake");
        expect_stat("split wake: woken at once", st_split_now, 3);
        expect_stat("split wake: parked", st_split_park, 9);
    endtask

    // reset with a load in every stage, then a re-issue in the first cycle
    // after it and a new issue as soon as ready rises
    task automatic t_reset();
        reset_stats();
        clear_env();
        for (int n = 0; n < 3; n++) begin
            drain();
            for (int k = 0; k < 6; k++) load(PAGE_A + 64'h3c + 16 * k, 3, k % 2);
            repeat (3 + n) tick();
            rst_next = 1;
            repeat (n + 1) tick();
            rst_next = 0;
            rei_q.delete();
            rei_q.push_back((next_lq + LQ_DEPTH - 1) % LQ_DEPTH);
            drain();
        end
        report("reset");
        expect_stat("reset: re-issue after reset", st_reissue, 3);
        expect_stat("reset: writebacks", st_wb, 6);
    endtask

    task automatic t_random(int n_ops);
        bit [63:0] pages [6];
        bit [63:0] hot_va[$];
        reset_stats();
        pages = '{PAGE_A, PAGE_B, PAGE_C, PAGE_D, PAGE_B + 64'h1000, PAGE_D + 64'h1000};
        for (int round = 0; round < n_ops / 40; round++) begin
            clear_env();
            wrap_rate  = 2;
            flush_rate = 15;
            ev_rate    = 10;
            foreach (pages[i]) begin
                int r;
                r = $urandom % 10;
                if (r == 0) tlb_miss[pages[i][63:12]] = 1;
                else if (r == 1) tlb_fault[pages[i][63:12]] = 1 + $urandom % 2;
                else if (r == 2) tlb_io[pages[i][63:12]] = 1;
            end
            hot_va.delete();
            for (int n = 0; n < 10; n++) begin
                bit [47:0] pa;
                bit [63:0] va;
                va = pages[$urandom%6] + ($urandom % 4096);
                pa = map_pa(va);
                hot_va.push_back(va);
                case ($urandom % 3)
                    0:       l1_miss[pa[47:6]] = $urandom % 16;
                    1:       l1_retry[pa[47:6]] = 1;
                    default: add_sb(pa, 1 + $urandom % 16);
                endcase
            end
            for (int n = 0; n < 12; n++) begin
                bit [47:0] pa;
                bit [63:0] va;
                int        nb;
                nb = 1 << ($urandom % 4);
                va = pages[$urandom%6] + (($urandom % 4096) & ~(nb - 1));
                pa = map_pa(va);
                hot_va.push_back(va);
                add_store($urandom % 60, pa, nb, ($urandom % 8) != 0, ($urandom % 4) != 0,
                          ($urandom % 8) != 0);
            end
            for (int n = 0; n < 8; n++) pend[$urandom%60] = 1;
            reissue_parked();
            for (int n = 0; n < 40; n++) begin
                bit [63:0] va;
                int        sz;
                sz = $urandom % 4;
                va = pages[$urandom%6] + ($urandom % 4096);
                // half of the loads go near a store, a store buffer line or a line end
                if ($urandom % 2 == 0) begin
                    case ($urandom % 3)
                        0:       va = hot_va[$urandom%hot_va.size()] + ($urandom % 16) - 8;
                        1:       va = (va | 64'h3f) - ($urandom % 8);
                        default: va = hot_va[$urandom%hot_va.size()] + ($urandom % 4);
                    endcase
                end
                if ($urandom % 3 != 0) va = va & ~((1 << sz) - 1);
                if ($urandom % 50 == 0) va = va ^ 64'h0100_0000_0000_0000;
                load(va, sz, $urandom, ($urandom % 16 == 0) ? `NB_OP_LR : `NB_OP_LOAD,
                     $urandom % 64, ($urandom % 6) == 0, $urandom % 60,
                     ($urandom % 4 == 0) ? 1 : 0);
            end
            // reset in mid-traffic now and then, with an issue in the first ready cycle
            if (round % 7 == 6) begin
                repeat (5) tick();
                rst_next = 1;
                repeat (2) tick();
                rst_next = 0;
                for (int e = 0; e < LQ_DEPTH; e++) lq[e].parked = 0;
                rei_q.delete();
            end
            drain();
            flush_rate = 0;
            head_tag   = next_tag - 8'd1;
        end
        report("random");
        expect_stat("random: writebacks", st_wb, n_ops / 4);
        expect_stat("random: re-issues", st_reissue, 5);
    endtask

    // ========================================================================
    // Main
    // ========================================================================
    initial begin
        errors      = 0;
        cyc         = 0;
        next_tag    = 8'd10;
        head_tag    = 8'd9;
        next_lq     = 0;
        flush_cycle = -1;
        rst_prev    = 1;
        head_prev   = 0;
        tlb_q_v     = 0;
        l1_q1_v     = 0;
        l1_q2_v     = 0;
        sq_q_v      = 0;
        sb_q_v      = 0;
        for (int e = 0; e < LQ_DEPTH; e++) begin
            lq[e].tag        = 0;
            lq[e].size       = 0;
            lq[e].sign_ext   = 0;
            lq[e].op         = 0;
            lq[e].sq_pos     = 0;
            lq[e].pred_valid = 0;
            lq[e].pred_sq    = 0;
            lq[e].parked     = 0;
        end
        clear_env();
        rst_next = 1;
        repeat (3) tick();
        rst_next = 0;

        t_sizes();
        t_forward();
        t_split();
        t_park();
        t_flush();
        t_reissue();
        t_wrap();
        t_reset();
        t_bound();
        t_split_wake();
        t_random(2000);

        if (errors == 0) $display("PASS tb_load_pipe");
        else $fatal(1, "FAIL tb_load_pipe: %0d errors", errors);
        $finish;
    end

endmodule
