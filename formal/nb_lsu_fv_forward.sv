// ============================================================================
// nb_lsu_fv_forward.sv : store queue forwarding proof harness
// ============================================================================
`include "nb_lsu_defs.vh"

// The store queue at four entries with a ROB and DTLB model. The expected
// search result is formed from the entry state as a flat youngest-first
// select and compared with the two-stage search one cycle later. With SEARCH
// set the harness checks the unresolved flag and bound instead, against its
// own record of which store halves have translated.
module nb_lsu_fv_forward #(
    parameter bit SEARCH = 1'b0
) (
    input logic clk,

    // ROB actions
    input logic [ 2:0] alloc_n,
    input logic [11:0] alloc_op,
    input logic [ 7:0] alloc_size,
    input logic [ 2:0] commit_n,
    input logic        flush_req,
    input logic [ 2:0] flush_at,

    // issue ports
    input logic        sta_valid,
    input logic [ 1:0] sta_idx,
    input logic [ 7:0] sta_base,
    input logic        std_valid,
    input logic [ 1:0] std_idx,
    input logic [63:0] std_data,

    // DTLB and store buffer
    input logic       tlb_hit,
    input logic [1:0] tlb_line,
    input logic [1:0] tlb_fault,
    input logic       tlb_io,
    input logic       walk_done,
    input logic       drn_ready,

    // load searches
    input logic [1:0] srch_valid,
    input logic [3:0] srch_line,
    input logic [11:0] srch_off,
    input logic [5:0] srch_len,
    input logic [5:0] srch_pos,
    input logic [5:0] pred_ptr
);

    localparam SQ_DEPTH = 4;
    localparam IDX_W = 2;
    localparam PTR_W = 3;
    localparam TAG_W = `NB_TAG_W;
    localparam LINE_W = `NB_LINE_W;
    localparam BYTES = `NB_LINE_BYTES;
    localparam XLEN = `NB_XLEN;

    // ========================================================================
    // Reset in the first cycle
    // ========================================================================
    logic rst;
    logic init = 1'b1;

    always_ff @(posedge clk) init <= 1'b0;
    assign rst = init;

    // ========================================================================
    // ROB model
    // ========================================================================
    logic [PTR_W-1:0] head_ptr;
    logic [PTR_W-1:0] cmt_ptr;
    logic [PTR_W-1:0] tail_ptr;
    logic [TAG_W-1:0] base_tag;
    logic [TAG_W-1:0] head_tag;
    logic [TAG_W-1:0] flush_tag;
    logic             flush_valid;
    logic [      2:0] cready;
    logic [      2:0] ready_n;
    logic             drain;
    logic [      3:0] sta_done;
    logic [      3:0] std_done;
    logic [      3:0] is_fence;
    logic [      3:0] is_atomic;
    logic [      1:0] entry_size [0:3];
    logic [PTR_W-1:0] used;
    logic [PTR_W-1:0] open_n;
    logic [      3:0] alloc_valid;
    logic [     11:0] alloc_ptr;
    logic [     31:0] alloc_tag;
    logic [IDX_W-1:0] cmt_offset [0:3];
    logic [      3:0] open_entry;
    logic             sta_ready;
    logic             std_ready;

    assign used        = tail_ptr - head_ptr;
    assign open_n      = tail_ptr - cmt_ptr;
    assign head_tag    = base_tag - 8'd1;
    assign flush_valid = flush_req;
    assign flush_tag   = base_tag + TAG_W'(flush_at);

    always_comb begin
        for (int k = 0; k < 4; k++) begin
            alloc_valid[k]       = (k < alloc_n);
            alloc_ptr[k*3+:3]    = tail_ptr + PTR_W'(k);
            alloc_tag[k*8+:8]    = base_tag + TAG_W'(open_n) + TAG_W'(k);
        end
        for (int i = 0; i < 4; i++) begin
            cmt_offset[i] = IDX_W'(i - cmt_ptr[IDX_W-1:0]);
            open_entry[i] = ({1'b0, cmt_offset[i]} < open_n);
        end
    end

    always_comb begin
        assume (alloc_n <= 3'd4 - used);
        assume (!flush_valid || (alloc_n == 3'd0));
        assume (commit_n <= cready);
        assume (!flush_valid || ((flush_at <= open_n) && (flush_at >= commit_n)));
        for (int k = 0; k < 4; k++) begin
            logic [2:0] op;
            op = alloc_op[k*3+:3];
            assume ((op == `NB_OP_STORE) || (op == `NB_OP_SC) || (op == `NB_OP_AMO) ||
                    (op == `NB_OP_FENCE_TSO));
        end

        // each op issued once, after allocation, fences never
        assume (!sta_valid || (open_entry[sta_idx] && !sta_done[sta_idx] && !is_fence[sta_idx]));
        assume (!std_valid || (open_entry[std_idx] && !std_done[std_idx] && !is_fence[std_idx]));

        // a searching load sits between the commit pointer and the tail
        for (int p = 0; p < 2; p++) begin
            logic [PTR_W-1:0] pos;
            pos = srch_pos[p*3+:3];
            assume (!srch_valid[p] || (PTR_W'(pos - cmt_ptr) <= open_n));
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            head_ptr <= '0;
            cmt_ptr  <= '0;
            tail_ptr <= '0;
            base_tag <= '0;
            cready   <= '0;
            sta_done <= '0;
            std_done <= '0;
        end else begin
            head_ptr <= head_ptr + PTR_W'(drain);
            cmt_ptr  <= cmt_ptr + commit_n;
            base_tag <= base_tag + TAG_W'(commit_n);
            tail_ptr <= flush_valid ? cmt_ptr + flush_at : tail_ptr + alloc_n;
            cready   <= flush_valid ? 3'd0 : ready_n;
            for (int i = 0; i < 4; i++) begin
                logic [IDX_W-1:0] tail_offset;
                tail_offset = IDX_W'(i - tail_ptr[IDX_W-1:0]);
                if (!flush_valid && ({1'b0, tail_offset} < alloc_n)) begin
                    sta_done[i] <= 1'b0;
                    std_done[i] <= 1'b0;
                    is_fence[i]   <= (alloc_op[tail_offset*3+:3] == `NB_OP_FENCE_TSO);
                    is_atomic[i]  <= (alloc_op[tail_offset*3+:3] == `NB_OP_SC) ||
                                     (alloc_op[tail_offset*3+:3] == `NB_OP_AMO);
                    entry_size[i] <= alloc_size[tail_offset*2+:2];
                end else begin
                    if (sta_valid && sta_ready && (sta_idx == i)) sta_done[i] <= 1'b1;
                    if (std_valid && std_ready && (std_idx == i)) std_done[i] <= 1'b1;
                end
            end
        end
    end

    // ========================================================================
    // DTLB: every request is answered in the next cycle
    // ========================================================================
    logic [`NB_PA_W-1:0] tlb_paddr;

    assign tlb_paddr = {40'd0, tlb_line, 6'd0};

    // ========================================================================
    // Load search inputs: one run of one to eight bytes inside a line
    // ========================================================================
    logic [ 2*LINE_W-1:0] srch_line_bus;
    logic [ 2*BYTES-1:0]  srch_mask_bus;
    logic [        11:0]  srch_off_bus;
    logic [         5:0]  srch_pos_bus;

    always_comb begin
        for (int p = 0; p < 2; p++) begin
            logic [5:0] off;
            logic [3:0] len;
            off = srch_off[p*6+:6];
            len = {1'b0, srch_len[p*3+:3]} + 4'd1;
            assume ({1'b0, off} + {3'b000, len} <= 7'd64);
            srch_line_bus[p*LINE_W+:LINE_W] = {40'd0, srch_line[p*2+:2]};
            srch_mask_bus[p*BYTES+:BYTES]   = ((64'd1 << len) - 64'd1) << off;
            srch_off_bus[p*6+:6]            = off;
        end
    end

    // ========================================================================
    // Unit under proof
    // ========================================================================
    logic [          1:0] srch_fwd;
    logic [     2*XLEN-1:0] srch_data;
    logic [          1:0] srch_wait;
    logic [        6-1:0] srch_wait_ptr;
    logic [          1:0] srch_unres;
    logic [        6-1:0] srch_bound;
    logic [IDX_W:0]       flush_keep;

    nb_lsu_store_queue #(
        .SQ_DEPTH(SQ_DEPTH)
    ) u_store_queue (
        .clk             (clk),
        .rst             (rst),
        .s_sta_valid     (sta_valid),
        .s_sta_ready     (sta_ready),
        .s_sta_tag       (base_tag + TAG_W'(cmt_offset[sta_idx])),
        .s_sta_sq_idx    (sta_idx),
        .s_sta_base      ({56'd0, sta_base}),
        .s_sta_offset    (64'd0),
        .s_std_valid     (std_valid),
        .s_std_ready     (std_ready),
        .s_std_sq_idx    (std_idx),
        .s_std_data      (std_data),
        .m_tlb_req_valid (),
        .m_tlb_req_vaddr (),
        .m_tlb_req_store (),
        .m_tlb_resp_hit  (tlb_hit),
        .m_tlb_resp_paddr(tlb_paddr),
        .m_tlb_resp_fault(tlb_fault),
        .m_tlb_resp_io   (tlb_io),
        .walk_done       (walk_done),
        .alloc_valid     (alloc_valid),
        .alloc_ptr       (alloc_ptr),
        .alloc_tag       (alloc_tag),
        .alloc_op        (alloc_op),
        .alloc_size      (alloc_size),
        .alloc_ssit      ('0),
        .head_ptr        (head_ptr),
        .cmt_ptr         (cmt_ptr),
        .tail_ptr        (tail_ptr),
        .commit_n        (commit_n),
        .head_tag        (head_tag),
        .flush_valid     (flush_valid),
        .flush_tag       (flush_tag),
        .flush_keep      (flush_keep),
        .cmt_tags        (),
        .cmt_valid       (),
        .ready_n         (ready_n),
        .srch_valid      (srch_valid),
        .srch_line       (srch_line_bus),
        .srch_mask       (srch_mask_bus),
        .srch_off        (srch_off_bus),
        .srch_sq_pos     (srch_pos),
        .srch_fwd        (srch_fwd),
        .srch_data       (srch_data),
        .srch_wait       (srch_wait),
        .srch_wait_ptr   (srch_wait_ptr),
        .srch_wait_data  (),
        .srch_unres      (srch_unres),
        .srch_unres_ssit (),
        .srch_bound      (srch_bound),
        .pred_ptr        (pred_ptr),
        .pred_pending    (),
        .res_valid       (),
        .res_ptr         (),
        .data_valid      (),
        .data_idx        (),
        .fault_valid     (),
        .fault_tag       (),
        .fault_cause     (),
        .fault_vaddr     (),
        .drn_valid       (),
        .drn_ready       (drn_ready),
        .drn_line        (),
        .drn_off         (),
        .drn_mask        (),
        .drn_data        (),
        .drn_kind        (),
        .drain           (drain),
        .cm_valid        (),
        .cm_op           (),
        .cm_pa           (),
        .cm_size         (),
        .cm_data         (),
        .cm_resolved     (),
        .cm_data_ok      (),
        .cm_fault        (),
        .cm_io           ()
    );

    // ========================================================================
    // Expected result, formed in L2 from the entry state
    // ========================================================================
    logic [      3:0] valid;
    logic [      3:0] wrap;
    logic [      3:0] resolved_now;
    logic [      3:0] usable_kind;
    logic [      3:0] has_data;
    logic [      3:0] lo_known;
    logic [      3:0] hi_known;
    logic [LINE_W-1:0] lo_line   [0:3];
    logic [LINE_W-1:0] hi_line   [0:3];
    logic [ BYTES-1:0] lo_mask   [0:3];
    logic [ BYTES-1:0] hi_mask   [0:3];
    logic [  XLEN-1:0] data_now  [0:3];
    logic [       5:0] store_off [0:3];
    logic [IDX_W-1:0] head_offset [0:3];

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic s2_lo;
            logic s2_hi;
            s2_lo           = u_store_queue.s2_hit_lo[i];
            s2_hi           = u_store_queue.s2_hit_hi[i];
            valid[i]        = u_store_queue.valid_reg[i] && !u_store_queue.fault_reg[i] &&
                              !u_store_queue.s2_fault[i];
            wrap[i]         = u_store_queue.wrap_reg[i];
            resolved_now[i] = u_store_queue.resolved[i] || u_store_queue.s2_resolves[i];
            lo_known[i]     = u_store_queue.lo_ok_reg[i] || s2_lo;
            hi_known[i]     = u_store_queue.hi_ok_reg[i] || s2_hi;
            lo_line[i]      = s2_lo ? tlb_paddr[47:6] : u_store_queue.line_lo_reg[i];
            hi_line[i]      = s2_hi ? tlb_paddr[47:6] : u_store_queue.line_hi_reg[i];
            lo_mask[i]      = u_store_queue.mask_lo_reg[i];
            hi_mask[i]      = u_store_queue.mask_hi_reg[i];
            usable_kind[i]  = u_store_queue.plain_reg[i] && !u_store_queue.split_reg[i] &&
                              !u_store_queue.io_reg[i] && !((s2_lo || s2_hi) && tlb_io);
            has_data[i]     = u_store_queue.data_ok_next[i];
            data_now[i]     = u_store_queue.data_next[i];
            store_off[i]    = u_store_queue.va_reg[i][5:0];
            head_offset[i]  = IDX_W'(i - head_ptr[IDX_W-1:0]);
        end
    end

    // ========================================================================
    // Tag, issue and commit invariants
    // ========================================================================
    logic [3:0] entry_tagged;
    logic [3:0] entry_issued;
    logic [3:0] entry_ready;

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic [PTR_W-1:0] ptr;
            logic [PTR_W-1:0] cmt_rel;
            logic             in_queue;
            logic             committed;
            logic             counted;
            logic             ready;
            logic             translated;
            ptr        = head_ptr + PTR_W'(head_offset[i]);
            cmt_rel    = ptr - cmt_ptr;
            in_queue   = ({1'b0, head_offset[i]} < used);
            committed  = ({1'b0, head_offset[i]} < PTR_W'(cmt_ptr - head_ptr));
            counted    = open_entry[i] && ({1'b0, cmt_offset[i]} < cready);
            ready      = u_store_queue.fault_reg[i] ||
                         (u_store_queue.resolved[i] && u_store_queue.data_ok_reg[i]);
            translated = u_store_queue.lo_ok_reg[i] || u_store_queue.hi_ok_reg[i] ||
                         u_store_queue.lo_park_reg[i] || u_store_queue.hi_park_reg[i] ||
                         u_store_queue.fault_reg[i] || u_store_queue.split_reg[i] ||
                         u_store_queue.io_reg[i];

            // tag and wrap bit follow the position
            entry_tagged[i] = !in_queue ||
                              ((u_store_queue.tag_reg[i] == base_tag + TAG_W'($signed(cmt_rel))) &&
                               (u_store_queue.wrap_reg[i] == ptr[IDX_W]));

            // no translation before issue
            entry_issued[i] = !in_queue ||
                              (((sta_done[i] && !is_fence[i]) || !translated) &&
                               (u_store_queue.fence_reg[i] == is_fence[i]) &&
                               (u_store_queue.data_ok_reg[i] == (std_done[i] || is_fence[i])) &&
                               (!u_store_queue.lo_wake_reg[i] || u_store_queue.lo_park_reg[i]) &&
                               (!u_store_queue.hi_wake_reg[i] || u_store_queue.hi_park_reg[i]) &&
                               !(u_store_queue.lo_park_reg[i] && u_store_queue.lo_ok_reg[i]) &&
                               !(u_store_queue.hi_park_reg[i] && u_store_queue.hi_ok_reg[i]));

            // committed and counted entries are ready
            entry_ready[i] = !(committed || counted) || ready;
        end
    end

    // ========================================================================
    // One translation per half
    // ========================================================================
    logic [3:0] entry_single;

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic       live;
            logic       rei_on;
            logic       s1_on;
            logic       s2_on;
            logic [2:0] lo_count;
            logic [2:0] hi_count;
            live     = u_store_queue.valid_reg[i] && !u_store_queue.fault_reg[i];
            rei_on   = u_store_queue.u_address_pipe.rei_valid_reg &&
                       (u_store_queue.u_address_pipe.rei_idx_reg == i);
            s1_on    = u_store_queue.u_address_pipe.s1_valid_reg &&
                       (u_store_queue.u_address_pipe.s1_idx_reg == i);
            s2_on    = u_store_queue.u_address_pipe.s2_valid_reg &&
                       (u_store_queue.u_address_pipe.s2_idx_reg == i);
            lo_count = 3'(u_store_queue.lo_ok_reg[i]) + 3'(u_store_queue.lo_park_reg[i]) +
                       3'(rei_on && !u_store_queue.u_address_pipe.rei_hi_reg) +
                       3'(s1_on && !u_store_queue.u_address_pipe.s1_hi_reg) +
                       3'(s2_on && !u_store_queue.u_address_pipe.s2_hi_reg);
            hi_count = 3'(u_store_queue.hi_ok_reg[i]) + 3'(u_store_queue.hi_park_reg[i]) +
                       3'(rei_on && u_store_queue.u_address_pipe.rei_hi_reg) +
                       3'(s1_on && u_store_queue.u_address_pipe.s1_hi_reg) +
                       3'(s1_on && u_store_queue.u_address_pipe.s1_more_reg) +
                       3'(s2_on && u_store_queue.u_address_pipe.s2_hi_reg);
            entry_single[i] = !live || ((lo_count <= 3'd1) && (hi_count <= 3'd1) &&
                                        ((sta_done[i] && !is_fence[i]) ||
                                         ((lo_count == 3'd0) && (hi_count == 3'd0))));
        end
    end

    // ========================================================================
    // Queue invariants that close the induction
    // ========================================================================
    logic [3:0] entry_ok;

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic [  7:0] size_bytes;
            logic [127:0] span;
            logic [  1:0] sz;
            sz          = u_store_queue.size_reg[i];
            size_bytes  = (sz == 2'd0) ? 8'h01 : (sz == 2'd1) ? 8'h03 :
                          (sz == 2'd2) ? 8'h0f : 8'hff;
            span        = {120'd0, size_bytes} << u_store_queue.va_reg[i][5:0];
            entry_ok[i] = (u_store_queue.valid_reg[i] == ({1'b0, head_offset[i]} < used)) &&
                          (u_store_queue.split_reg[i] ||
                           !(u_store_queue.hi_ok_reg[i] || u_store_queue.hi_park_reg[i])) &&
                          (!(u_store_queue.lo_ok_reg[i] || u_store_queue.hi_ok_reg[i] ||
                             u_store_queue.lo_park_reg[i] || u_store_queue.hi_park_reg[i] ||
                             (u_store_queue.u_address_pipe.s2_valid_reg &&
                              (u_store_queue.u_address_pipe.s2_idx_reg == i) &&
                              u_store_queue.valid_reg[i])) ||
                           ((lo_mask[i] == span[63:0]) && (hi_mask[i] == span[127:64])));
        end
        if (!rst) begin
            assert (!u_store_queue.u_address_pipe.rei_valid_reg ||
                    !u_store_queue.u_address_pipe.rei_hi_reg ||
                    u_store_queue.split_reg[u_store_queue.u_address_pipe.rei_idx_reg]);
            assert (!u_store_queue.u_address_pipe.s1_valid_reg ||
                    !u_store_queue.u_address_pipe.s1_hi_reg ||
                    !u_store_queue.valid_reg[u_store_queue.u_address_pipe.s1_idx_reg] ||
                    u_store_queue.split_reg[u_store_queue.u_address_pipe.s1_idx_reg]);
            assert (!u_store_queue.u_address_pipe.s2_valid_reg ||
                    !u_store_queue.u_address_pipe.s2_hi_reg ||
                    !u_store_queue.valid_reg[u_store_queue.u_address_pipe.s2_idx_reg] ||
                    u_store_queue.split_reg[u_store_queue.u_address_pipe.s2_idx_reg]);
            assert (used <= 3'd4);
            assert (PTR_W'(cmt_ptr - head_ptr) <= used);
            assert (cready <= open_n);
            assert (&entry_ok);
            assert (&entry_tagged);
            assert (&entry_issued);
            assert (&entry_ready);
            assert (&entry_single);
        end
    end

    // ========================================================================
    // Resolution record, for the unresolved flag and bound
    // ========================================================================
    // Only the identity of the S2 pass and its AGU fault are taken from the
    // store-address pipe. Line crossing follows the issued address, and a
    // store counts as resolved once every half has translated or it faulted.
    logic [      3:0] rec_cross;
    logic [      3:0] rec_lo;
    logic [      3:0] rec_hi;
    logic [      3:0] rec_fault;
    logic [      3:0] live_entry;
    logic [      3:0] lo_now;
    logic [      3:0] hi_now;
    logic [      3:0] fault_now;
    logic [      3:0] resolved_seen;
    logic             sta_cross;
    logic             pass_on;
    logic [IDX_W-1:0] pass_idx;
    logic             pass_hi;
    logic             pass_fault;
    logic             pass_hit;

    always_comb begin
        logic [1:0] sz;
        logic [2:0] align;
        logic [6:0] last;
        logic       misaligned;
        sz         = entry_size[sta_idx];
        align      = {sz == `NB_SZ_DOUBLE, sz[1], sz != `NB_SZ_BYTE};
        last       = {1'b0, sta_base[5:0]} + 7'(align);
        misaligned = is_atomic[sta_idx] && |(sta_base[2:0] & align);
        sta_cross  = last[6] && !misaligned;
    end

    assign pass_idx   = u_store_queue.u_address_pipe.s2_idx_reg;
    assign pass_hi    = u_store_queue.u_address_pipe.s2_hi_reg;
    assign pass_fault = u_store_queue.u_address_pipe.xl_fault;
    assign pass_hit   = tlb_hit && !pass_fault;
    assign pass_on    = u_store_queue.u_address_pipe.s2_valid_reg && live_entry[pass_idx] &&
                        !rec_fault[pass_idx];

    always_comb begin
        for (int i = 0; i < 4; i++) live_entry[i] = ({1'b0, head_offset[i]} < used);
    end

    // a second half that faults before its first has translated is parked
    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic here;
            here             = pass_on && (pass_idx == i);
            lo_now[i]        = rec_lo[i] || (here && !pass_hi && pass_hit);
            hi_now[i]        = rec_hi[i] || (here && pass_hi && pass_hit);
            fault_now[i]     = rec_fault[i] || (here && pass_fault && (!pass_hi || rec_lo[i]));
            resolved_seen[i] = is_fence[i] || fault_now[i] ||
                               (lo_now[i] && (!rec_cross[i] || hi_now[i]));
        end
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            rec_cross <= '0;
            rec_lo    <= '0;
            rec_hi    <= '0;
            rec_fault <= '0;
        end else begin
            for (int i = 0; i < 4; i++) begin
                logic [IDX_W-1:0] tail_offset;
                tail_offset = IDX_W'(i - tail_ptr[IDX_W-1:0]);
                if (!flush_valid && ({1'b0, tail_offset} < alloc_n)) begin
                    rec_cross[i] <= 1'b0;
                    rec_lo[i]    <= 1'b0;
                    rec_hi[i]    <= 1'b0;
                    rec_fault[i] <= 1'b0;
                end else begin
                    if (sta_valid && sta_ready && (sta_idx == i)) rec_cross[i] <= sta_cross;
                    rec_lo[i]    <= lo_now[i];
                    rec_hi[i]    <= hi_now[i];
                    rec_fault[i] <= fault_now[i];
                end
            end
        end
    end

    // The record matches the entry state. Only the split bit lags, in the
    // cycle in which the first S1 pass of the store writes it.
    logic [3:0] entry_record;

    always_comb begin
        for (int i = 0; i < 4; i++) begin
            logic s1_first;
            s1_first        = u_store_queue.u_address_pipe.s1_valid_reg &&
                              u_store_queue.u_address_pipe.s1_new_reg &&
                              (u_store_queue.u_address_pipe.s1_idx_reg == i);
            entry_record[i] = !live_entry[i] ||
                              ((entry_size[i] == u_store_queue.size_reg[i]) &&
                               (is_atomic[i] == u_store_queue.atomic[i]) &&
                               (rec_lo[i] == u_store_queue.lo_ok_reg[i]) &&
                               (rec_hi[i] == u_store_queue.hi_ok_reg[i]) &&
                               (rec_fault[i] == u_store_queue.fault_reg[i]) &&
                               ((rec_cross[i] == u_store_queue.split_reg[i]) ||
                                (s1_first && !u_store_queue.split_reg[i])));
        end
        if (!rst && SEARCH) begin
            assert (&entry_record);
        end
    end

    logic [     1:0] exp_valid;
    logic [     1:0] exp_found;
    logic [     1:0] exp_fwd;
    logic [     1:0] exp_unres;
    logic [XLEN-1:0] exp_data [0:1];
    logic [PTR_W-1:0] exp_ptr [0:1];
    logic [     1:0] exp_unres_seen;
    logic [PTR_W-1:0] exp_bound [0:1];

    for (genvar p = 0; p < 2; p++) begin : g_expect
        logic [LINE_W-1:0] ld_line;
        logic [ BYTES-1:0] ld_mask;
        logic [       5:0] ld_off;
        logic [ PTR_W-1:0] ld_pos;
        logic [ PTR_W-1:0] older_n;
        logic [       3:0] older;
        logic [       3:0] hit;
        logic [       3:0] covers;
        logic              found;
        logic [ IDX_W-1:0] pick;
        logic              unres;
        logic              pick_covers;
        logic              fwd_now;
        logic              unres_seen;
        logic [ PTR_W-1:0] bound;

        assign ld_line = srch_line_bus[p*LINE_W+:LINE_W];
        assign ld_mask = srch_mask_bus[p*BYTES+:BYTES];
        assign ld_off  = srch_off_bus[p*6+:6];
        assign ld_pos  = srch_pos[p*3+:3];
        assign older_n = ld_pos - head_ptr;

        // youngest overlapping store in age order from the head
        logic [IDX_W-1:0] at [0:3];

        always_comb begin
            for (int k = 0; k < 4; k++) begin
                logic lo_hit;
                logic hi_hit;
                logic [IDX_W-1:0] e;
                e         = IDX_W'(head_ptr[IDX_W-1:0] + k);
                at[k]     = e;
                older[k]  = u_store_queue.valid_reg[e] && (k < older_n);
                lo_hit    = lo_known[e] && (lo_line[e] == ld_line) && |(lo_mask[e] & ld_mask);
                hi_hit    = hi_known[e] && (hi_line[e] == ld_line) && |(hi_mask[e] & ld_mask);
                hit[k]    = older[k] && valid[e] && (lo_hit || hi_hit);
                covers[k] = lo_hit ? ((ld_mask & ~lo_mask[e]) == '0) :
                                     ((ld_mask & ~hi_mask[e]) == '0);
            end
        end

        assign found = |hit;
        assign pick  = hit[3] ? at[3] : hit[2] ? at[2] : hit[1] ? at[1] : at[0];
        assign pick_covers = hit[3] ? covers[3] : hit[2] ? covers[2] : hit[1] ? covers[1] :
                             covers[0];
        assign unres = |(older & ~{resolved_now[at[3]], resolved_now[at[2]],
                                   resolved_now[at[1]], resolved_now[at[0]]});
        assign fwd_now = found && pick_covers && usable_kind[pick] && has_data[pick];

        // oldest older unresolved store, by the record, and the bound distance
        always_comb begin
            logic [PTR_W-1:0] oldest;
            logic [PTR_W-1:0] youngest;
            logic [PTR_W-1:0] unres_dist;
            logic [PTR_W-1:0] fwd_dist;
            unres_seen = 1'b0;
            oldest     = '0;
            for (int k = 3; k >= 0; k--) begin
                if ((k < older_n) && live_entry[at[k]] && !resolved_seen[at[k]]) begin
                    unres_seen = 1'b1;
                    oldest     = PTR_W'(k);
                end
            end
            youngest   = hit[3] ? 3'd3 : hit[2] ? 3'd2 : hit[1] ? 3'd1 : 3'd0;
            unres_dist = older_n - oldest;
            fwd_dist   = older_n - youngest - 3'd1;
            if (!unres_seen) bound = '0;
            else if (fwd_now && (fwd_dist < unres_dist)) bound = fwd_dist;
            else bound = unres_dist;
        end

        always_ff @(posedge clk) begin
            if (rst) begin
                exp_valid[p] <= 1'b0;
            end else begin
                exp_valid[p] <= srch_valid[p];
            end
            exp_found[p]      <= found;
            exp_fwd[p]        <= fwd_now;
            exp_data[p]       <= data_now[pick] >> {ld_off - store_off[pick], 3'b000};
            exp_ptr[p]        <= {wrap[pick], pick};
            exp_unres[p]      <= unres;
            exp_unres_seen[p] <= unres_seen;
            exp_bound[p]      <= bound;
        end

        if (SEARCH) begin : g_search
            // ================================================================
            // Property: unresolved flag and bound of the search
            // ================================================================
            always_comb begin
                if (!rst) begin
                    assert (srch_unres[p] == (exp_valid[p] && exp_unres_seen[p]));
                    assert (srch_bound[p*3+:3] == (exp_valid[p] ? exp_bound[p] : 3'd0));
                end
            end
        end else begin : g_forward
            // ================================================================
            // Property: forwarding picks the youngest older covering store
            // ================================================================
            always_comb begin
                if (!rst) begin
                    assert (srch_fwd[p] == (exp_valid[p] && exp_fwd[p]));
                    assert (!srch_fwd[p] || (srch_data[p*XLEN+:XLEN] == exp_data[p]));
                    assert (srch_wait[p] == (exp_valid[p] && exp_found[p] && !exp_fwd[p]));
                    assert (!srch_wait[p] || (srch_wait_ptr[p*3+:3] == exp_ptr[p]));
                    assert (srch_unres[p] == (exp_valid[p] && exp_unres[p]));
                end
            end
        end
    end

endmodule
