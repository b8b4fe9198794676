// ============================================================================
// nb_lsu_formal_sva.sv : formal properties as concurrent assertions
// ============================================================================
`include "nb_lsu_defs.vh"

// ============================================================================
// Forwarding picks the youngest older covering store
// ============================================================================
module nb_lsu_forward_sva #(
    parameter SQ_DEPTH = 64,
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input logic                  clk,
    input logic                  rst,
    input logic [  SQ_PTR_W-1:0] head_ptr,
    input logic [  SQ_DEPTH-1:0] valid_reg,
    input logic [  SQ_DEPTH-1:0] wrap_reg,
    input logic [  SQ_DEPTH-1:0] fault_reg,
    input logic [  SQ_DEPTH-1:0] s2_fault,
    input logic [  SQ_DEPTH-1:0] resolved,
    input logic [  SQ_DEPTH-1:0] s2_resolves,
    input logic [  SQ_DEPTH-1:0] lo_ok_reg,
    input logic [  SQ_DEPTH-1:0] hi_ok_reg,
    input logic [  SQ_DEPTH-1:0] s2_hit_lo,
    input logic [  SQ_DEPTH-1:0] s2_hit_hi,
    input logic [  SQ_DEPTH-1:0] plain_reg,
    input logic [  SQ_DEPTH-1:0] split_reg,
    input logic [  SQ_DEPTH-1:0] io_reg,
    input logic [  SQ_DEPTH-1:0] data_ok_next,
    input logic [          41:0] line_lo_reg [0:SQ_DEPTH-1],
    input logic [          41:0] line_hi_reg [0:SQ_DEPTH-1],
    input logic [          63:0] mask_lo_reg [0:SQ_DEPTH-1],
    input logic [          63:0] mask_hi_reg [0:SQ_DEPTH-1],
    input logic [          63:0] data_next   [0:SQ_DEPTH-1],
    input logic [          63:0] va_reg      [0:SQ_DEPTH-1],
    input logic [          47:0] m_tlb_resp_paddr,
    input logic                  m_tlb_resp_io,
    input logic [           1:0] srch_valid,
    input logic [          83:0] srch_line,
    input logic [         127:0] srch_mask,
    input logic [          11:0] srch_off,
    input logic [2*SQ_PTR_W-1:0] srch_sq_pos,
    input logic [           1:0] srch_fwd,
    input logic [         127:0] srch_data,
    input logic [           1:0] srch_wait,
    input logic [2*SQ_PTR_W-1:0] srch_wait_ptr,
    input logic [           1:0] srch_unres
);

    function automatic int unsigned lin(input logic [SQ_PTR_W-1:0] ptr);
        return ptr[SQ_IDX_W] * SQ_DEPTH + ptr[SQ_IDX_W-1:0];
    endfunction

    for (genvar p = 0; p < 2; p++) begin : g_port
        logic                found;
        logic                fwd;
        logic                unres;
        logic [        63:0] data;
        logic [SQ_PTR_W-1:0] ptr;
        logic                l3_valid;
        logic                l3_found;
        logic                l3_fwd;
        logic                l3_unres;
        logic [        63:0] l3_data;
        logic [SQ_PTR_W-1:0] l3_ptr;

        // flat youngest-first select in age order from the head
        always_comb begin
            logic [41:0] ld_line;
            logic [63:0] ld_mask;
            logic [ 5:0] ld_off;
            int unsigned older_n;
            found   = 1'b0;
            fwd     = 1'b0;
            unres   = 1'b0;
            data    = '0;
            ptr     = '0;
            ld_line = srch_line[p*42+:42];
            ld_mask = srch_mask[p*64+:64];
            ld_off  = srch_off[p*6+:6];
            older_n = (lin(srch_sq_pos[p*SQ_PTR_W+:SQ_PTR_W]) + 2 * SQ_DEPTH - lin(head_ptr)) %
                      (2 * SQ_DEPTH);
            for (int k = 0; k < SQ_DEPTH; k++) begin
                int unsigned e;
                logic        older;
                logic [41:0] lo_line;
                logic [41:0] hi_line;
                logic        lo_hit;
                logic        hi_hit;
                logic        covers;
                logic        usable;
                e       = (head_ptr[SQ_IDX_W-1:0] + k) % SQ_DEPTH;
                older   = valid_reg[e] && (k < older_n);
                lo_line = s2_hit_lo[e] ? m_tlb_resp_paddr[47:6] : line_lo_reg[e];
                hi_line = s2_hit_hi[e] ? m_tlb_resp_paddr[47:6] : line_hi_reg[e];
                lo_hit  = (lo_ok_reg[e] || s2_hit_lo[e]) && (lo_line == ld_line) &&
                          |(mask_lo_reg[e] & ld_mask);
                hi_hit  = (hi_ok_reg[e] || s2_hit_hi[e]) && (hi_line == ld_line) &&
                          |(mask_hi_reg[e] & ld_mask);
                covers  = lo_hit ? ((ld_mask & ~mask_lo_reg[e]) == '0) :
                                   ((ld_mask & ~mask_hi_reg[e]) == '0);
                usable  = plain_reg[e] && !split_reg[e] && !io_reg[e] &&
                          !((s2_hit_lo[e] || s2_hit_hi[e]) && m_tlb_resp_io);
                if (older && !fault_reg[e] && !s2_fault[e] && (lo_hit || hi_hit)) begin
                    found = 1'b1;
                    fwd   = covers && usable && data_ok_next[e];
                    data  = data_next[e] >> {ld_off - va_reg[e][5:0], 3'b000};
                    ptr   = {wrap_reg[e], SQ_IDX_W'(e)};
                end
                if (older && !resolved[e] && !s2_resolves[e]) begin
                    unres = 1'b1;
                end
            end
        end

        always_ff @(posedge clk) begin
            if (rst) begin
                l3_valid <= 1'b0;
            end else begin
                l3_valid <= srch_valid[p];
            end
            l3_found <= found;
            l3_fwd   <= fwd;
            l3_unres <= unres;
            l3_data  <= data;
            l3_ptr   <= ptr;
        end

        a_fwd_youngest :
        assert property (@(posedge clk) disable iff (rst)
            srch_fwd[p] == (l3_valid && l3_fwd));
        a_fwd_data :
        assert property (@(posedge clk) disable iff (rst)
            srch_fwd[p] |-> (srch_data[p*64+:64] == l3_data));
        a_fwd_wait :
        assert property (@(posedge clk) disable iff (rst)
            srch_wait[p] == (l3_valid && l3_found && !l3_fwd));
        a_fwd_wait_ptr :
        assert property (@(posedge clk) disable iff (rst)
            srch_wait[p] |-> (srch_wait_ptr[p*SQ_PTR_W+:SQ_PTR_W] == l3_ptr));
        a_fwd_unres :
        assert property (@(posedge clk) disable iff (rst)
            srch_unres[p] == (l3_valid && l3_unres));
    end

endmodule

bind nb_lsu_store_queue nb_lsu_forward_sva #(
    .SQ_DEPTH(SQ_DEPTH)
) u_forward_sva (
    .clk             (clk),
    .rst             (rst),
    .head_ptr        (head_ptr),
    .valid_reg       (valid_reg),
    .wrap_reg        (wrap_reg),
    .fault_reg       (fault_reg),
    .s2_fault        (s2_fault),
    .resolved        (resolved),
    .s2_resolves     (s2_resolves),
    .lo_ok_reg       (lo_ok_reg),
    .hi_ok_reg       (hi_ok_reg),
    .s2_hit_lo       (s2_hit_lo),
    .s2_hit_hi       (s2_hit_hi),
    .plain_reg       (plain_reg),
    .split_reg       (split_reg),
    .io_reg          (io_reg),
    .data_ok_next    (data_ok_next),
    .line_lo_reg     (line_lo_reg),
    .line_hi_reg     (line_hi_reg),
    .mask_lo_reg     (mask_lo_reg),
    .mask_hi_reg     (mask_hi_reg),
    .data_next       (data_next),
    .va_reg          (va_reg),
    .m_tlb_resp_paddr(m_tlb_resp_paddr),
    .m_tlb_resp_io   (m_tlb_resp_io),
    .srch_valid      (srch_valid),
    .srch_line       (srch_line),
    .srch_mask       (srch_mask),
    .srch_off        (srch_off),
    .srch_sq_pos     (srch_sq_pos),
    .srch_fwd        (srch_fwd),
    .srch_data       (srch_data),
    .srch_wait       (srch_wait),
    .srch_wait_ptr   (srch_wait_ptr),
    .srch_unres      (srch_unres)
);

// ============================================================================
// Store queue invariants behind the forwarding proof
// ============================================================================
module nb_lsu_forward_inv_sva #(
    parameter SQ_DEPTH = 64,
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input logic                clk,
    input logic                rst,
    input logic [SQ_PTR_W-1:0] head_ptr,
    input logic [SQ_PTR_W-1:0] cmt_ptr,
    input logic [SQ_PTR_W-1:0] tail_ptr,
    input logic [         2:0] commit_n,
    input logic                flush_valid,
    input logic [SQ_DEPTH-1:0] valid_reg,
    input logic [SQ_DEPTH-1:0] wrap_reg,
    input logic [SQ_DEPTH-1:0] fence_reg,
    input logic [SQ_DEPTH-1:0] split_reg,
    input logic [SQ_DEPTH-1:0] lo_ok_reg,
    input logic [SQ_DEPTH-1:0] hi_ok_reg,
    input logic [SQ_DEPTH-1:0] lo_park_reg,
    input logic [SQ_DEPTH-1:0] hi_park_reg,
    input logic [SQ_DEPTH-1:0] lo_wake_reg,
    input logic [SQ_DEPTH-1:0] hi_wake_reg,
    input logic [SQ_DEPTH-1:0] io_reg,
    input logic [SQ_DEPTH-1:0] fault_reg,
    input logic [SQ_DEPTH-1:0] data_ok_reg,
    input logic [SQ_DEPTH-1:0] resolved,
    input logic [         7:0] tag_reg     [0:SQ_DEPTH-1],
    input logic [         1:0] size_reg    [0:SQ_DEPTH-1],
    input logic [        63:0] va_reg      [0:SQ_DEPTH-1],
    input logic [        63:0] mask_lo_reg [0:SQ_DEPTH-1],
    input logic [        63:0] mask_hi_reg [0:SQ_DEPTH-1],
    input logic                rei_valid,
    input logic                rei_hi,
    input logic [SQ_IDX_W-1:0] rei_idx,
    input logic                s1_valid,
    input logic                s1_hi,
    input logic                s1_more,
    input logic [SQ_IDX_W-1:0] s1_idx,
    input logic                s2_valid,
    input logic                s2_hi,
    input logic [SQ_IDX_W-1:0] s2_idx
);

    function automatic int unsigned lin(input logic [SQ_PTR_W-1:0] ptr);
        return ptr[SQ_IDX_W] * SQ_DEPTH + ptr[SQ_IDX_W-1:0];
    endfunction

    function automatic int unsigned span(input logic [SQ_PTR_W-1:0] a,
                                         input logic [SQ_PTR_W-1:0] b);
        return (lin(a) + 2 * SQ_DEPTH - lin(b)) % (2 * SQ_DEPTH);
    endfunction

    // The flush cycle clears the removed entries and the tail moves back one
    // cycle later, so in that cycle the valid entries only need to start at
    // the head and lie below the tail.
    logic recover;

    always_ff @(posedge clk) begin
        if (rst) recover <= 1'b0;
        else recover <= flush_valid;
    end

    logic in_range;
    logic hi_split;
    logic mask_span;
    logic ages_rise;
    logic wrap_ok;
    logic commit_ready;
    logic park_ok;
    logic fence_ok;
    logic single;

    always_comb begin
        int unsigned used;
        int unsigned committed;
        logic [7:0]  last_age;
        used         = span(tail_ptr, head_ptr);
        committed    = span(cmt_ptr, head_ptr);
        in_range     = (used <= SQ_DEPTH) && (committed <= used);
        hi_split     = 1'b1;
        mask_span    = 1'b1;
        ages_rise    = 1'b1;
        wrap_ok      = 1'b1;
        commit_ready = 1'b1;
        park_ok      = 1'b1;
        fence_ok     = 1'b1;
        single       = 1'b1;
        last_age     = '0;
        for (int k = 0; k < SQ_DEPTH; k++) begin
            int unsigned          e;
            logic [SQ_PTR_W-1:0] ptr;
            e   = (head_ptr[SQ_IDX_W-1:0] + k) % SQ_DEPTH;
            ptr = SQ_PTR_W'(lin(head_ptr) + k);
            if (recover ? (valid_reg[e] && ((k >= used) ||
                                            ((k > 0) && !valid_reg[(e + SQ_DEPTH - 1) % SQ_DEPTH]))) :
                          (valid_reg[e] != (k < used)))
                in_range = 1'b0;
            if ((k < used) && valid_reg[e]) begin
                logic [  7:0] size_bytes;
                logic [127:0] bytes;
                logic         translating;
                logic         ready;
                if (wrap_reg[e] != ptr[SQ_IDX_W]) wrap_ok = 1'b0;

                // uncommitted ages rise from the commit pointer
                if (k >= committed) begin
                    if ((k > committed) && ((tag_reg[e] - tag_reg[cmt_ptr[SQ_IDX_W-1:0]]) <= last_age))
                        ages_rise = 1'b0;
                    last_age = tag_reg[e] - tag_reg[cmt_ptr[SQ_IDX_W-1:0]];
                end

                // committed entries and those committing now are ready
                ready = fault_reg[e] || (resolved[e] && data_ok_reg[e]);
                if (((k < committed) || (k < committed + commit_n)) && !ready) commit_ready = 1'b0;

                if (!split_reg[e] && (hi_ok_reg[e] || hi_park_reg[e])) hi_split = 1'b0;
                size_bytes  = (size_reg[e] == 2'd0) ? 8'h01 : (size_reg[e] == 2'd1) ? 8'h03 :
                              (size_reg[e] == 2'd2) ? 8'h0f : 8'hff;
                bytes       = {120'd0, size_bytes} << va_reg[e][5:0];
                translating = lo_ok_reg[e] || hi_ok_reg[e] || lo_park_reg[e] || hi_park_reg[e] ||
                              (s2_valid && (s2_idx == e));
                if (translating && ((mask_lo_reg[e] != bytes[63:0]) || (mask_hi_reg[e] != bytes[127:64])))
                    mask_span = 1'b0;

                if ((lo_wake_reg[e] && !lo_park_reg[e]) || (hi_wake_reg[e] && !hi_park_reg[e]) ||
                    (lo_park_reg[e] && lo_ok_reg[e]) || (hi_park_reg[e] && hi_ok_reg[e]))
                    park_ok = 1'b0;
                if (fence_reg[e] && (!data_ok_reg[e] || lo_ok_reg[e] || hi_ok_reg[e] ||
                                     lo_park_reg[e] || hi_park_reg[e] || split_reg[e] || io_reg[e]))
                    fence_ok = 1'b0;

                // each half translated, parked or in the pipe once at most
                if (!fault_reg[e]) begin
                    int unsigned lo_count;
                    int unsigned hi_count;
                    lo_count = lo_ok_reg[e] + lo_park_reg[e] +
                               (rei_valid && (rei_idx == e) && !rei_hi) +
                               (s1_valid && (s1_idx == e) && !s1_hi) +
                               (s2_valid && (s2_idx == e) && !s2_hi);
                    hi_count = hi_ok_reg[e] + hi_park_reg[e] +
                               (rei_valid && (rei_idx == e) && rei_hi) +
                               (s1_valid && (s1_idx == e) && (s1_hi || s1_more)) +
                               (s2_valid && (s2_idx == e) && s2_hi);
                    if ((lo_count > 1) || (hi_count > 1)) single = 1'b0;
                end
            end
        end
    end

    a_sq_in_range :
    assert property (@(posedge clk) disable iff (rst) in_range);
    a_sq_hi_split :
    assert property (@(posedge clk) disable iff (rst) hi_split);
    a_sq_pipe_hi_split :
    assert property (@(posedge clk) disable iff (rst)
        (!rei_valid || !rei_hi || split_reg[rei_idx]) &&
        (!s1_valid || !s1_hi || !valid_reg[s1_idx] || split_reg[s1_idx]) &&
        (!s2_valid || !s2_hi || !valid_reg[s2_idx] || split_reg[s2_idx]));
    a_sq_mask_span :
    assert property (@(posedge clk) disable iff (rst) mask_span);
    a_sq_ages :
    assert property (@(posedge clk) disable iff (rst) ages_rise);
    a_sq_wrap :
    assert property (@(posedge clk) disable iff (rst) wrap_ok);
    a_sq_commit_ready :
    assert property (@(posedge clk) disable iff (rst) commit_ready);
    a_sq_park :
    assert property (@(posedge clk) disable iff (rst) park_ok);
    a_sq_fence :
    assert property (@(posedge clk) disable iff (rst) fence_ok);
    a_sq_single :
    assert property (@(posedge clk) disable iff (rst) single);

endmodule

bind nb_lsu_store_queue nb_lsu_forward_inv_sva #(
    .SQ_DEPTH(SQ_DEPTH)
) u_forward_inv_sva (
    .clk        (clk),
    .rst        (rst),
    .head_ptr   (head_ptr),
    .cmt_ptr    (cmt_ptr),
    .tail_ptr   (tail_ptr),
    .commit_n   (commit_n),
    .flush_valid(flush_valid),
    .valid_reg  (valid_reg),
    .wrap_reg   (wrap_reg),
    .fence_reg  (fence_reg),
    .split_reg  (split_reg),
    .lo_ok_reg  (lo_ok_reg),
    .hi_ok_reg  (hi_ok_reg),
    .lo_park_reg(lo_park_reg),
    .hi_park_reg(hi_park_reg),
    .lo_wake_reg(lo_wake_reg),
    .hi_wake_reg(hi_wake_reg),
    .io_reg     (io_reg),
    .fault_reg  (fault_reg),
    .data_ok_reg(data_ok_reg),
    .resolved   (resolved),
    .tag_reg    (tag_reg),
    .size_reg   (size_reg),
    .va_reg     (va_reg),
    .mask_lo_reg(mask_lo_reg),
    .mask_hi_reg(mask_hi_reg),
    .rei_valid  (u_address_pipe.rei_valid_reg),
    .rei_hi     (u_address_pipe.rei_hi_reg),
    .rei_idx    (u_address_pipe.rei_idx_reg),
    .s1_valid   (u_address_pipe.s1_valid_reg),
    .s1_hi      (u_address_pipe.s1_hi_reg),
    .s1_more    (u_address_pipe.s1_more_reg),
    .s1_idx     (u_address_pipe.s1_idx_reg),
    .s2_valid   (u_address_pipe.s2_valid_reg),
    .s2_hi      (u_address_pipe.s2_hi_reg),
    .s2_idx     (u_address_pipe.s2_idx_reg)
);

// ============================================================================
// The load queue keeps program order
// ============================================================================
module nb_lsu_order_sva #(
    parameter LQ_DEPTH = 96,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1
) (
    input logic                clk,
    input logic                rst,
    input logic [LQ_PTR_W-1:0] head_ptr,
    input logic [LQ_PTR_W-1:0] tail_ptr,
    input logic [LQ_PTR_W-1:0] chk_ptr,
    input logic [         7:0] head_tag,
    input logic                flush_valid,
    input logic                recover,
    input logic [  LQ_IDX_W:0] flush_keep,
    input logic [         2:0] commit_n,
    input logic [LQ_DEPTH-1:0] valid_reg,
    input logic [LQ_DEPTH-1:0] remove,
    input logic [LQ_DEPTH-1:0] commit_hit,
    input logic [LQ_DEPTH-1:0] alloc_hit,
    input logic [         7:0] tag_reg   [0:LQ_DEPTH-1]
);

    function automatic int unsigned lin(input logic [LQ_PTR_W-1:0] ptr);
        return ptr[LQ_IDX_W] * LQ_DEPTH + ptr[LQ_IDX_W-1:0];
    endfunction

    function automatic int unsigned span(input logic [LQ_PTR_W-1:0] a,
                                         input logic [LQ_PTR_W-1:0] b);
        return (lin(a) + 2 * LQ_DEPTH - lin(b)) % (2 * LQ_DEPTH);
    endfunction

    logic [LQ_DEPTH-1:0] in_queue;
    logic                ages_rise;
    logic                suffix;
    logic                at_tail;
    logic                at_head;
    int unsigned         kept;

    // The tail moves back in the cycle after a flush, so the entries held then
    // are the valid ones, which must still lie inside the old tail.
    int unsigned used;
    int unsigned held;

    always_comb begin
        int unsigned checked;
        logic        removing;
        logic [7:0]  last_age;
        used      = span(tail_ptr, head_ptr);
        held      = recover ? $countones(valid_reg) : used;
        checked   = span(chk_ptr, head_ptr);
        ages_rise = 1'b1;
        suffix    = 1'b1;
        at_tail   = 1'b1;
        at_head   = 1'b1;
        removing  = 1'b0;
        kept      = 0;
        last_age  = '0;
        for (int i = 0; i < LQ_DEPTH; i++) begin
            int unsigned head_offset;
            head_offset = (i + LQ_DEPTH - head_ptr[LQ_IDX_W-1:0]) % LQ_DEPTH;
            in_queue[i] = (head_offset < held);
        end
        for (int k = 0; k < LQ_DEPTH; k++) begin
            int unsigned e;
            e = (head_ptr[LQ_IDX_W-1:0] + k) % LQ_DEPTH;
            if (k < held) begin
                if ((k > 0) && ((tag_reg[e] - head_tag) <= last_age)) ages_rise = 1'b0;
                last_age = tag_reg[e] - head_tag;
                if (removing && !remove[e]) suffix = 1'b0;
                removing = removing || remove[e];
                kept++;
                if (commit_hit[e] && ((k >= commit_n) || (k >= checked))) at_head = 1'b0;
            end
            if (alloc_hit[e] && valid_reg[e]) at_tail = 1'b0;
        end
        for (int i = 0; i < LQ_DEPTH; i++) begin
            int unsigned tail_offset;
            tail_offset = (i + LQ_DEPTH - tail_ptr[LQ_IDX_W-1:0]) % LQ_DEPTH;
            if (alloc_hit[i] && (tail_offset >= 4)) at_tail = 1'b0;
        end
    end

    a_order_range :
    assert property (@(posedge clk) disable iff (rst) valid_reg == in_queue);
    a_order_held :
    assert property (@(posedge clk) disable iff (rst) held <= used);
    a_order_ages :
    assert property (@(posedge clk) disable iff (rst) ages_rise);
    a_order_flush_suffix :
    assert property (@(posedge clk) disable iff (rst) suffix);
    a_order_flush_keep :
    assert property (@(posedge clk) disable iff (rst) recover |-> (flush_keep == kept));
    a_order_alloc_tail :
    assert property (@(posedge clk) disable iff (rst) at_tail);
    a_order_commit_head :
    assert property (@(posedge clk) disable iff (rst) at_head);

endmodule

bind nb_lsu_load_queue nb_lsu_order_sva #(
    .LQ_DEPTH(LQ_DEPTH)
) u_order_sva (
    .clk        (clk),
    .rst        (rst),
    .head_ptr   (head_ptr),
    .tail_ptr   (tail_ptr),
    .chk_ptr    (chk_ptr),
    .head_tag   (head_tag),
    .flush_valid(flush_valid),
    .recover    (u_order.recover_reg),
    .flush_keep (flush_keep),
    .commit_n   (commit_n),
    .valid_reg  (u_entries.valid_reg),
    .remove     (u_entries.remove),
    .commit_hit (u_entries.commit_hit),
    .alloc_hit  (u_entries.alloc_hit),
    .tag_reg    (u_entries.tag_reg)
);

// ============================================================================
// No load passes the check unreplayed when the rule needs a replay, store
// numbers, and the head passes in time
// ============================================================================
module nb_lsu_replay_rule_sva #(
    parameter LQ_DEPTH = 96,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_DEPTH = 64,
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter SQ_PTR_W = SQ_IDX_W + 1,
    parameter SEQ_W    = 16,
    parameter BKT_W    = `NB_BUCKET_W,
    parameter BOUND    = 11
) (
    input logic                  clk,
    input logic                  rst,
    input logic [           1:0] filter,
    input logic                  inv_valid,
    input logic [          41:0] inv_line,
    input logic                  fill_valid,
    input logic [           1:0] wr_valid,
    input logic [2*LQ_IDX_W-1:0] wr_idx,
    input logic [           1:0] wr_split,
    input logic [   2*BKT_W-1:0] wr_bucket0,
    input logic [   2*BKT_W-1:0] wr_bucket1,
    input logic [  LQ_PTR_W-1:0] head_ptr,
    input logic [  LQ_PTR_W-1:0] tail_ptr,
    input logic [  LQ_PTR_W-1:0] rpl_ptr,
    input logic [  LQ_PTR_W-1:0] chk_ptr,
    input logic [           2:0] pass_count,
    input logic [           3:0] win_valid,
    input logic [           3:0] win_done,
    input logic [           3:0] win_nocheck,
    input logic [           3:0] win_reord,
    input logic [           3:0] win_unres,
    input logic [SQ_PTR_W-1:0]   sq_head_ptr,
    input logic [SQ_PTR_W-1:0]   det_sq_pos,
    input logic [  LQ_DEPTH-1:0] remove,
    input logic                  rpl_issue,
    input logic [  LQ_IDX_W-1:0] req_idx,
    input logic [          47:0] req_addr,
    input logic                  resp_valid,
    input logic [           1:0] resp_code,
    input logic                  hop_rd_valid,
    input logic                  hop_late_valid,
    input logic                  flush_valid,
    input logic                  squash_valid,

    // address check, store queue state and the searches of both pipes
    input logic                  achk_en,
    input logic [   SEQ_W-1:0]   seq,
    input logic                  sq_drain,
    input logic [SQ_DEPTH-1:0]   sq_valid,
    input logic [SQ_DEPTH-1:0]   sq_resolved,
    input logic [SQ_DEPTH-1:0]   sq_s2_resolves,
    input logic [SQ_DEPTH-1:0]   sq_fault,
    input logic [SQ_DEPTH-1:0]   sq_split,
    input logic [SQ_DEPTH-1:0]   sq_lo_ok,
    input logic [SQ_DEPTH-1:0]   sq_hi_ok,
    input logic [SQ_DEPTH-1:0]   sq_s2_hit_lo,
    input logic [SQ_DEPTH-1:0]   sq_s2_hit_hi,
    input logic [        41:0]   sq_line_lo [0:SQ_DEPTH-1],
    input logic [        41:0]   sq_line_hi [0:SQ_DEPTH-1],
    input logic [        63:0]   sq_mask_lo [0:SQ_DEPTH-1],
    input logic [        63:0]   sq_mask_hi [0:SQ_DEPTH-1],
    input logic [        47:0]   tlb_paddr,
    input logic [           1:0] srch_valid,
    input logic [          83:0] srch_line,
    input logic [         127:0] srch_mask,
    input logic [2*SQ_PTR_W-1:0] srch_sq_pos,
    input logic [2*LQ_IDX_W-1:0] srch_idx,
    input logic [           1:0] srch_high
);

    // Entry flags as the window showed them once the entry had executed
    logic [LQ_DEPTH-1:0] seen_nocheck;
    logic [LQ_DEPTH-1:0] seen_reord;
    logic [LQ_DEPTH-1:0] seen_unres;

    // Events and reads since each entry was last written by a pipe
    logic [LQ_DEPTH-1:0] snoop_seen;
    logic [LQ_DEPTH-1:0] fill_seen;
    logic [LQ_DEPTH-1:0] rpl_seen;
    logic [LQ_DEPTH-1:0] got_lo;
    logic [LQ_DEPTH-1:0] got_hi;
    logic [LQ_DEPTH-1:0] missed;
    logic [LQ_DEPTH-1:0] split;
    logic [   BKT_W-1:0] bucket0     [0:LQ_DEPTH-1];
    logic [   BKT_W-1:0] bucket1     [0:LQ_DEPTH-1];
    logic [SQ_PTR_W-1:0] seen_sq_pos [0:LQ_DEPTH-1];

    logic [         1:0] req_pipe;
    logic [         1:0] req_half_pipe;
    logic [         1:0] req_void_pipe;
    logic [LQ_IDX_W-1:0] req_idx_pipe [0:1];
    logic [LQ_DEPTH-1:0] younger;
    logic [LQ_DEPTH-1:0] older;
    logic [LQ_DEPTH-1:0] taken_older;
    logic [         3:0] pass_need;
    logic [   BKT_W-1:0] inv_bucket;
    logic [        11:0] inv_page_off;

    function automatic int depth_of(int idx);
        return (idx - int'(head_ptr[LQ_IDX_W-1:0]) + LQ_DEPTH) % LQ_DEPTH;
    endfunction

    assign inv_page_off = {inv_line[5:0], 6'b000000};
    assign inv_bucket   = `NB_BUCKET_OF(inv_page_off);

    // Entries younger and older than the one being read
    always_comb begin
        for (int i = 0; i < LQ_DEPTH; i++) begin
            younger[i] = rpl_issue && (depth_of(i) > depth_of(int'(req_idx)));
            older[i]   = rpl_issue && (depth_of(i) < depth_of(int'(req_idx)));
        end
    end

    // request routing to the response two cycles later
    always_ff @(posedge clk) begin
        if (rst) begin
            req_pipe <= '0;
        end else begin
            req_pipe <= {req_pipe[0], rpl_issue};
        end
        req_half_pipe   <= {req_half_pipe[0], split[req_idx] && (req_addr[5:0] == 6'd0)};
        req_void_pipe   <= {younger[req_idx_pipe[0]], 1'b0};
        req_idx_pipe[0] <= req_idx;
        req_idx_pipe[1] <= req_idx_pipe[0];
    end

    always_ff @(posedge clk) begin
        for (int k = 0; k < 4; k++) begin
            int unsigned e;
            e = (rpl_ptr[LQ_IDX_W-1:0] + k) % LQ_DEPTH;
            if (win_valid[k] && win_done[k]) begin
                seen_nocheck[e] <= win_nocheck[k];
                seen_reord[e]   <= win_reord[k];
                seen_unres[e]   <= win_unres[k];
            end
        end
        if (win_valid[0] && win_done[0]) begin
            seen_sq_pos[rpl_ptr[LQ_IDX_W-1:0]] <= det_sq_pos;
        end
    end

    always_ff @(posedge clk) begin
        for (int i = 0; i < LQ_DEPTH; i++) begin
            logic written;
            logic snoop_now;
            logic credit;
            written   = 1'b0;
            snoop_now = 1'b0;
            for (int p = 0; p < 2; p++) begin
                if (wr_valid[p] && (wr_idx[p*LQ_IDX_W+:LQ_IDX_W] == i)) begin
                    written    = 1'b1;
                    split[i]   <= wr_split[p];
                    bucket0[i] <= wr_bucket0[p*BKT_W+:BKT_W];
                    bucket1[i] <= wr_bucket1[p*BKT_W+:BKT_W];
                    snoop_now  = inv_valid && ((inv_bucket == wr_bucket0[p*BKT_W+:BKT_W]) ||
                                               (wr_split[p] && (inv_bucket == wr_bucket1[p*BKT_W+:BKT_W])));
                end
            end
            credit = req_pipe[1] && !req_void_pipe[1] && !younger[i] && resp_valid &&
                     (resp_code == `NB_RESP_HIT) && (req_idx_pipe[1] == i);
            if (written) begin
                missed[i]     <= 1'b0;
                snoop_seen[i] <= snoop_now;
                fill_seen[i]  <= fill_valid;
                rpl_seen[i]   <= taken_older[i];
                got_lo[i]     <= 1'b0;
                got_hi[i]     <= 1'b0;
            end else begin
                snoop_seen[i] <= snoop_seen[i] ||
                                 (inv_valid && ((inv_bucket == bucket0[i]) ||
                                                (split[i] && (inv_bucket == bucket1[i]))));
                fill_seen[i]  <= fill_seen[i] || fill_valid;
                rpl_seen[i]   <= rpl_seen[i] || taken_older[i];
                missed[i]     <= missed[i] || (req_pipe[1] && resp_valid && (resp_code != `NB_RESP_HIT) &&
                                               (req_idx_pipe[1] == i));
                if (younger[i]) begin
                    got_lo[i] <= 1'b0;
                    got_hi[i] <= 1'b0;
                end else if (credit) begin
                    got_lo[i] <= got_lo[i] || !req_half_pipe[1];
                    got_hi[i] <= got_hi[i] || req_half_pipe[1];
                end
            end
        end
    end

    // ------------------------------------------------------------------------
    // Stores that can change a load's value unseen
    // ------------------------------------------------------------------------
    // Each search records the older stores that are unresolved and younger
    // than the youngest older resolved store that overlaps that half. Such a
    // store makes the load dangerous once its address turns out to overlap.
    // The record of a slot is dropped when the SQ entry leaves.
    logic [SQ_DEPTH-1:0] cand_lo   [0:LQ_DEPTH-1];
    logic [SQ_DEPTH-1:0] cand_hi   [0:LQ_DEPTH-1];
    logic [        41:0] half_line [0:LQ_DEPTH-1][0:1];
    logic [        63:0] half_mask [0:LQ_DEPTH-1][0:1];
    logic [LQ_DEPTH-1:0] danger;
    logic [LQ_DEPTH-1:0] achk_seen;
    logic [SQ_DEPTH-1:0] sq_lo_ok_last;
    logic [SQ_DEPTH-1:0] sq_hi_ok_last;
    logic [SQ_DEPTH-1:0] srch_cand  [0:1];
    logic [SQ_DEPTH-1:0] srch_older [0:1];
    logic [   SEQ_W-1:0] number     [0:SQ_DEPTH-1];
    logic [SQ_DEPTH-1:0] numbered;

    function automatic int unsigned sq_lin(input logic [SQ_PTR_W-1:0] ptr);
        return ptr[SQ_IDX_W] * SQ_DEPTH + ptr[SQ_IDX_W-1:0];
    endfunction

    for (genvar p = 0; p < 2; p++) begin : g_search
        always_comb begin
            logic [41:0] ld_line;
            logic [63:0] ld_mask;
            int unsigned older_n;
            int          fwd_k;
            ld_line  = srch_line[p*42+:42];
            ld_mask  = srch_mask[p*64+:64];
            older_n  = (sq_lin(srch_sq_pos[p*SQ_PTR_W+:SQ_PTR_W]) + 2 * SQ_DEPTH - sq_lin(sq_head_ptr)) %
                       (2 * SQ_DEPTH);
            fwd_k    = -1;
            srch_cand[p]  = '0;
            srch_older[p] = '0;
            for (int k = 0; k < SQ_DEPTH; k++) begin
                int unsigned e;
                logic [41:0] lo_line;
                logic [41:0] hi_line;
                logic        lo_hit;
                logic        hi_hit;
                e       = (sq_head_ptr[SQ_IDX_W-1:0] + k) % SQ_DEPTH;
                lo_line = sq_s2_hit_lo[e] ? tlb_paddr[47:6] : sq_line_lo[e];
                hi_line = sq_s2_hit_hi[e] ? tlb_paddr[47:6] : sq_line_hi[e];
                lo_hit  = (sq_lo_ok[e] || sq_s2_hit_lo[e]) && (lo_line == ld_line) && |(sq_mask_lo[e] & ld_mask);
                hi_hit  = (sq_hi_ok[e] || sq_s2_hit_hi[e]) && (hi_line == ld_line) && |(sq_mask_hi[e] & ld_mask);
                if (sq_valid[e] && (k < older_n)) begin
                    srch_older[p][e] = 1'b1;
                    if (!sq_fault[e] && (lo_hit || hi_hit)) fwd_k = k;
                end
            end
            for (int k = 0; k < SQ_DEPTH; k++) begin
                int unsigned e;
                e = (sq_head_ptr[SQ_IDX_W-1:0] + k) % SQ_DEPTH;
                if (srch_older[p][e] && !sq_resolved[e] && !sq_s2_resolves[e] && (k > fwd_k))
                    srch_cand[p][e] = 1'b1;
            end
        end
    end

    always_ff @(posedge clk) begin
        sq_lo_ok_last <= sq_lo_ok;
        sq_hi_ok_last <= sq_hi_ok;
    end

    always_ff @(posedge clk) begin
        if (rst) begin
            danger    <= '0;
            achk_seen <= '0;
            numbered  <= '0;
            for (int i = 0; i < LQ_DEPTH; i++) begin
                cand_lo[i] <= '0;
                cand_hi[i] <= '0;
            end
        end else begin
            // a half of a candidate store resolves onto the load's bytes
            for (int e = 0; e < SQ_DEPTH; e++) begin
                logic lo_new;
                logic hi_new;
                lo_new = sq_lo_ok[e] && !sq_lo_ok_last[e] && !sq_fault[e];
                hi_new = sq_hi_ok[e] && !sq_hi_ok_last[e] && !sq_fault[e];
                if (lo_new || hi_new) begin
                    for (int i = 0; i < LQ_DEPTH; i++) begin
                        for (int h = 0; h < 2; h++) begin
                            if ((h == 0) ? cand_lo[i][e] : cand_hi[i][e]) begin
                                if ((lo_new && (sq_line_lo[e] == half_line[i][h]) &&
                                     |(sq_mask_lo[e] & half_mask[i][h])) ||
                                    (hi_new && (sq_line_hi[e] == half_line[i][h]) &&
                                     |(sq_mask_hi[e] & half_mask[i][h])))
                                    danger[i] <= 1'b1;
                            end
                        end
                    end
                end
            end
            for (int i = 0; i < LQ_DEPTH; i++) begin
                cand_lo[i]   <= cand_lo[i] & sq_valid;
                cand_hi[i]   <= cand_hi[i] & sq_valid;
                achk_seen[i] <= achk_seen[i] || achk_en;
            end

            // a new search of the first half starts the record again
            for (int p = 0; p < 2; p++) begin
                int unsigned i;
                i = srch_idx[p*LQ_IDX_W+:LQ_IDX_W];
                if (srch_valid[p]) begin
                    half_line[i][srch_high[p]] <= srch_line[p*42+:42];
                    half_mask[i][srch_high[p]] <= srch_mask[p*64+:64];
                    if (srch_high[p]) begin
                        cand_hi[i] <= srch_cand[p];
                    end else begin
                        cand_lo[i]   <= srch_cand[p];
                        cand_hi[i]   <= '0;
                        danger[i]    <= 1'b0;
                        achk_seen[i] <= achk_en;
                    end
                end
            end

            // numbers of the older entries as each search computes them
            numbered <= numbered & sq_valid;
            for (int p = 0; p < 2; p++) begin
                if (srch_valid[p]) begin
                    for (int k = 0; k < SQ_DEPTH; k++) begin
                        int unsigned e;
                        e = (sq_head_ptr[SQ_IDX_W-1:0] + k) % SQ_DEPTH;
                        if (srch_older[p][e]) begin
                            numbered[e] <= 1'b1;
                            number[e]   <= seq + SEQ_W'(k);
                        end
                    end
                end
            end
            if (sq_drain) numbered[sq_head_ptr[SQ_IDX_W-1:0]] <= 1'b0;
        end
    end

    // Every SQ entry leaves with the number its searches computed
    a_store_number :
    assert property (@(posedge clk) disable iff (rst)
        (sq_drain && numbered[sq_head_ptr[SQ_IDX_W-1:0]]) |-> (seq == number[sq_head_ptr[SQ_IDX_W-1:0]]));

    logic pass_ok;
    logic pass_checked_ok;

    // A load passing on its replay took a read performed after every younger
    // entry had executed. Dropped reads and reads sent again mark nothing.
    always_comb begin
        for (int i = 0; i < LQ_DEPTH; i++) begin
            taken_older[i] = 1'b0;
            for (int k = 0; k < 4; k++) begin
                int unsigned e;
                e = (chk_ptr[LQ_IDX_W-1:0] + k) % LQ_DEPTH;
                if ((k < pass_count) && pass_need[k] && (got_lo[e] && (!split[e] || got_hi[e])) &&
                    (depth_of(int'(e)) < depth_of(i)))
                    taken_older[i] = 1'b1;
            end
        end
    end

    // With the check off for the load's whole life the rule is the
    // requirements' wording. In every case a dangerous store, or a reordered
    // load whose epoch changed, needs a replay.
    always_comb begin
        pass_ok         = 1'b1;
        pass_checked_ok = 1'b1;
        for (int k = 0; k < 4; k++) begin
            int unsigned e;
            logic        changed;
            logic        nocheck;
            logic        reord;
            logic        unres;
            logic        need;
            logic        need_checked;
            logic        replayed;
            e       = (chk_ptr[LQ_IDX_W-1:0] + k) % LQ_DEPTH;
            changed = (filter == `NB_FILTER_NUS_NRS) ? snoop_seen[e] :
                      (filter == `NB_FILTER_NUS_NRM) ? fill_seen[e] : 1'b1;
            // the window shows the checked entries themselves while nothing is in flight
            nocheck      = (rpl_ptr == chk_ptr) ? win_nocheck[k] : seen_nocheck[e];
            reord        = (rpl_ptr == chk_ptr) ? win_reord[k] : seen_reord[e];
            unres        = (rpl_ptr == chk_ptr) ? win_unres[k] : seen_unres[e];
            need         = !nocheck && (reord || rpl_seen[e]) && (unres || changed);
            need_checked = !nocheck && (danger[e] || ((reord || rpl_seen[e]) && changed));
            replayed     = got_lo[e] && (!split[e] || got_hi[e]);
            pass_need[k] = (achk_seen[e] || achk_en) ? need_checked : need;
            if ((k < pass_count) && !remove[e] && !replayed) begin
                if (need && !achk_seen[e] && !achk_en) pass_ok = 1'b0;
                if (need_checked) pass_checked_ok = 1'b0;
            end
        end
    end

    a_replay_before_pass :
    assert property (@(posedge clk) disable iff (rst) pass_ok);

    a_replay_checked_before_pass :
    assert property (@(posedge clk) disable iff (rst) pass_checked_ok);

    // Progress is counted only while the L1D answers hit, no head op uses
    // the replay port, the filter is not written and every squash is
    // followed at once by its flush. A
    // read can miss before its load reaches the check pointer, so a miss is
    // kept with the load.
    logic [LQ_PTR_W-1:0] chk_last;
    logic [         1:0] filter_last;
    logic                squash_last;
    logic                head_ready;
    logic                void_wait;
    logic                rule_broken;
    int unsigned         wait_count;

    // An entry behind the read pointer was seen executed there
    assign head_ready  = (chk_ptr != tail_ptr) &&
                         ((rpl_ptr == chk_ptr) ? (win_valid[0] && win_done[0] && (sq_head_ptr == det_sq_pos)) :
                                                 (sq_head_ptr == seen_sq_pos[chk_ptr[LQ_IDX_W-1:0]]));
    assign rule_broken = hop_rd_valid || hop_late_valid || (filter != filter_last) ||
                         (req_pipe[1] && resp_valid && (resp_code != `NB_RESP_HIT)) ||
                         missed[chk_ptr[LQ_IDX_W-1:0]] ||
                         (flush_valid != squash_last);

    always_ff @(posedge clk) begin
        if (rst) begin
            chk_last    <= '0;
            filter_last <= filter;
            squash_last <= 1'b0;
            void_wait   <= 1'b0;
            wait_count  <= 0;
        end else begin
            chk_last    <= chk_ptr;
            filter_last <= filter;
            squash_last <= squash_valid;
            if (!head_ready || (chk_ptr != chk_last)) begin
                wait_count <= head_ready ? 1 : 0;
                void_wait  <= rule_broken;
            end else begin
                wait_count <= wait_count + 1;
                void_wait  <= void_wait || rule_broken;
            end
        end
    end

    a_head_passes :
    assert property (@(posedge clk) disable iff (rst)
        (void_wait || rule_broken) || (wait_count <= BOUND));

endmodule

bind nb_lsu nb_lsu_replay_rule_sva #(
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH),
    .SQ_PTR_W(SQ_PTR_W),
    .SEQ_W   (SEQ_W)
) u_replay_rule_sva (
    .clk           (clk),
    .rst           (rst),
    .filter        (u_replay.filter),
    .inv_valid     (s_l1ev_inv_valid),
    .inv_line      (s_l1ev_inv_line),
    .fill_valid    (s_l1ev_fill_valid),
    .wr_valid      (wr_valid),
    .wr_idx        (wr_idx),
    .wr_split      (wr_split),
    .wr_bucket0    (wr_bucket0),
    .wr_bucket1    (wr_bucket1),
    .head_ptr      (lq_head_ptr),
    .tail_ptr      (lq_tail_ptr),
    .rpl_ptr       (u_replay.rpl_ptr),
    .chk_ptr       (u_replay.chk_ptr),
    .pass_count    (u_replay.pass_count),
    .win_valid     (u_replay.win_valid),
    .win_done      (u_replay.win_done),
    .win_nocheck   (u_replay.win_nocheck),
    .win_reord     (u_replay.win_reord),
    .win_unres     (u_replay.win_unres),
    .sq_head_ptr   (sq_head_ptr),
    .det_sq_pos    (u_replay.det_sq_pos),
    .remove        (u_load_queue.u_entries.remove),
    .rpl_issue     (u_replay.rpl_issue),
    .req_idx       (u_replay.rq_idx_reg),
    .req_addr      (u_replay.m_rp_req_addr),
    .resp_valid    (u_replay.m_rp_resp_valid),
    .resp_code     (u_replay.m_rp_resp_code),
    .hop_rd_valid  (u_replay.hop_rd_valid),
    .hop_late_valid(u_replay.hop_late_valid),
    .flush_valid   (s_flush_valid),
    .squash_valid  (m_squash_valid),
    .achk_en       (achk_en),
    .seq           (u_replay.u_store_window.seq_reg),
    .sq_drain      (sq_drain),
    .sq_valid      (u_store_queue.valid_reg),
    .sq_resolved   (u_store_queue.resolved),
    .sq_s2_resolves(u_store_queue.s2_resolves),
    .sq_fault      (u_store_queue.fault_reg),
    .sq_split      (u_store_queue.split_reg),
    .sq_lo_ok      (u_store_queue.lo_ok_reg),
    .sq_hi_ok      (u_store_queue.hi_ok_reg),
    .sq_s2_hit_lo  (u_store_queue.s2_hit_lo),
    .sq_s2_hit_hi  (u_store_queue.s2_hit_hi),
    .sq_line_lo    (u_store_queue.line_lo_reg),
    .sq_line_hi    (u_store_queue.line_hi_reg),
    .sq_mask_lo    (u_store_queue.mask_lo_reg),
    .sq_mask_hi    (u_store_queue.mask_hi_reg),
    .tlb_paddr     (u_store_queue.m_tlb_resp_paddr),
    .srch_valid    ({u_load_pipe1.srch_valid, u_load_pipe0.srch_valid}),
    .srch_line     ({u_load_pipe1.srch_line, u_load_pipe0.srch_line}),
    .srch_mask     ({u_load_pipe1.srch_mask, u_load_pipe0.srch_mask}),
    .srch_sq_pos   ({u_load_pipe1.srch_sq_pos, u_load_pipe0.srch_sq_pos}),
    .srch_idx      ({u_load_pipe1.l2_idx_reg, u_load_pipe0.l2_idx_reg}),
    .srch_high     ({u_load_pipe1.l2_high_reg, u_load_pipe0.l2_high_reg})
);

// ============================================================================
// Replay pipeline invariants behind the progress proof
// ============================================================================
module nb_lsu_progress_sva #(
    parameter LQ_DEPTH = 96,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_PTR_W = 7,
    parameter EPOCH_W  = 8,
    parameter BKT_W    = `NB_BUCKET_W,
    // window capture and table read of the address check
    parameter LOOKUP   = 2,
    // load record fields as the replay stages carry them
    parameter F_SPLIT  = 2 * `NB_SSIT_IDX_W + 2 * `NB_BUCKET_W + 3,
    parameter F_TAG    = F_SPLIT + 2 + `NB_SIZE_W + 3
) (
    input logic                          clk,
    input logic                          rst,
    input logic [                   1:0] filter,
    input logic                          achk_en,
    input logic [          LQ_PTR_W-1:0] head_ptr,
    input logic [          LQ_PTR_W-1:0] tail_ptr,
    input logic [          SQ_PTR_W-1:0] sq_head_ptr,
    input logic [          SQ_PTR_W-1:0] sq_tail_ptr,
    input logic                          flush_valid,
    input logic                          squash_valid,
    input logic [                   7:0] squash_tag,
    input logic [          LQ_DEPTH-1:0] entry_valid,
    input logic [          LQ_DEPTH-1:0] entry_done,
    input logic [                   7:0] entry_tag    [0:LQ_DEPTH-1],
    input logic [          SQ_PTR_W-1:0] entry_sq_pos [0:LQ_DEPTH-1],
    input logic [          LQ_PTR_W-1:0] chk_ptr,
    input logic [          LQ_PTR_W-1:0] rpl_ptr,
    input logic                          rq_valid,
    input logic                          rq_last,
    input logic                          rq_read,
    input logic [             F_TAG+7:0] rq_info,
    input logic                          s1_valid,
    input logic                          s1_last,
    input logic                          s1_read,
    input logic [             F_TAG+7:0] s1_info,
    input logic                          s2_valid,
    input logic                          s2_last,
    input logic                          s2_read,
    input logic [             F_TAG+7:0] s2_info,
    input logic                          s3_valid,
    input logic                          s3_read,
    input logic [             F_TAG+7:0] s3_info,
    input logic                          s3_hit,
    input logic                          s3_stop,
    input logic                          lo_sent,
    input logic                          lo_hit,
    input logic [                   1:0] hold,
    input logic                          late_valid,
    input logic [                   7:0] late_tag,
    input logic                          wait_flush,
    input logic                          rpl_issue,
    input logic                          resp_valid,
    input logic [                   1:0] resp_code,
    input logic                          hop_rd_valid,
    input logic                          hop_late_valid,
    input logic [                   3:0] win_valid,
    input logic [                   3:0] win_done,
    input logic [                   3:0] win_nocheck,
    input logic [                   3:0] win_unres,
    input logic [                   3:0] win_wrapped,
    input logic [         4*EPOCH_W-1:0] win_snoop0,
    input logic [         4*EPOCH_W-1:0] win_snoop1,
    input logic [           4*BKT_W-1:0] win_bucket0,
    input logic [           4*BKT_W-1:0] win_bucket1,
    input logic [         4*EPOCH_W-1:0] win_fill,
    input logic [         4*EPOCH_W-1:0] win_rpl,
    input logic [`NB_BUCKETS*EPOCH_W-1:0] snoop_epochs,
    input logic [           EPOCH_W-1:0] fill_epoch,
    input logic [           EPOCH_W-1:0] rpl_epoch
);

    function automatic int unsigned lin(input logic [LQ_PTR_W-1:0] ptr);
        return ptr[LQ_IDX_W] * LQ_DEPTH + ptr[LQ_IDX_W-1:0];
    endfunction

    function automatic int unsigned lq_span(input logic [LQ_PTR_W-1:0] a, input logic [LQ_PTR_W-1:0] b);
        return (lin(a) + 2 * LQ_DEPTH - lin(b)) % (2 * LQ_DEPTH);
    endfunction

    function automatic int unsigned at(input logic [LQ_PTR_W-1:0] ptr, input int unsigned n);
        return (ptr[LQ_IDX_W-1:0] + n) % LQ_DEPTH;
    endfunction

    function automatic int unsigned sq_dist(input logic [SQ_PTR_W-1:0] a, input logic [SQ_PTR_W-1:0] b);
        return SQ_PTR_W'(a - b);
    endfunction

    // ========================================================================
    // Cycles since the last break of the proof's rules
    // ========================================================================
    // Stage contents are compared with the proof only once every load in
    // flight entered under its rules.
    logic [1:0] filter_last;
    logic       achk_last;
    logic       squash_last;
    logic       flush_last;
    logic       rule_broken;
    int unsigned calm;

    // A write of the address check bit is a filter write: a split load read
    // under one setting can be decided again under the other between its lines.
    assign rule_broken = hop_rd_valid || hop_late_valid || (filter != filter_last) ||
                         (achk_en != achk_last) ||
                         (resp_valid && (resp_code != `NB_RESP_HIT)) || (flush_valid != squash_last) ||
                         (hold != 2'b00);

    always_ff @(posedge clk) begin
        if (rst) begin
            filter_last <= filter;
            achk_last   <= achk_en;
            squash_last <= 1'b0;
            flush_last  <= 1'b0;
            calm        <= 0;
        end else begin
            filter_last <= filter;
            achk_last   <= achk_en;
            squash_last <= squash_valid;
            flush_last  <= flush_valid;
            calm        <= rule_broken ? 0 : ((calm < 1000) ? calm + 1 : calm);
        end
    end

    // ========================================================================
    // Stages from the compare stage back to the request stage
    // ========================================================================
    logic [3:0] st_valid;
    logic [3:0] st_last;
    logic [3:0] st_read;
    logic [3:0] st_split;
    logic [7:0] st_tag [0:3];
    logic       busy;

    always_comb begin
        st_valid  = {rq_valid, s1_valid, s2_valid, s3_valid};
        st_last   = {rq_last, s1_last, s2_last, 1'b1};
        st_read   = {rq_read, s1_read, s2_read, s3_read};
        st_split  = {rq_info[F_SPLIT], s1_info[F_SPLIT], s2_info[F_SPLIT], s3_info[F_SPLIT]};
        st_tag[0] = s3_info[F_TAG+:8];
        st_tag[1] = s2_info[F_TAG+:8];
        st_tag[2] = s1_info[F_TAG+:8];
        st_tag[3] = rq_info[F_TAG+:8];
    end

    assign busy = |st_valid;

    // ========================================================================
    // Queue and pipeline shape
    // ========================================================================
    logic pointers_ok;
    logic sq_order_ok;
    logic done_ok;
    logic in_flight_ok;
    logic lines_ok;
    logic stamps_ok;

    always_comb begin
        int unsigned used;
        int unsigned next;
        int unsigned last_pos;
        used        = lq_span(tail_ptr, head_ptr);
        pointers_ok = (lq_span(chk_ptr, head_ptr) <= used) && (lq_span(rpl_ptr, chk_ptr) <= lq_span(tail_ptr, chk_ptr));

        // store positions of the loads lie in the SQ and rise in program order
        sq_order_ok = 1'b1;
        last_pos    = 0;
        for (int k = 0; k < LQ_DEPTH; k++) begin
            int unsigned pos;
            pos = sq_dist(entry_sq_pos[at(head_ptr, k)], sq_head_ptr);
            if ((k < used) && entry_valid[at(head_ptr, k)]) begin
                if ((pos > sq_dist(sq_tail_ptr, sq_head_ptr)) || (pos < last_pos)) sq_order_ok = 1'b0;
                last_pos = pos;
            end
        end

        // every load behind the read pointer has executed
        done_ok = 1'b1;
        for (int k = 0; k < LQ_DEPTH; k++) begin
            if ((k < lq_span(rpl_ptr, head_ptr)) && !entry_done[at(head_ptr, k)]) done_ok = 1'b0;
        end

        // loads from chk_ptr to rpl_ptr in flight in age order
        in_flight_ok = 1'b1;
        next         = 0;
        for (int x = 0; x < 4; x++) begin
            if (st_valid[x] && st_last[x]) begin
                if (st_tag[x] != entry_tag[at(chk_ptr, next)]) in_flight_ok = 1'b0;
                next++;
            end
        end
        if (next != lq_span(rpl_ptr, chk_ptr)) in_flight_ok = 1'b0;

        // the first line of a split read runs one stage ahead of its second
        lines_ok = (lo_sent == (rq_valid && !rq_last));
        if (lo_sent && ((rpl_ptr == tail_ptr) || !entry_done[rpl_ptr[LQ_IDX_W-1:0]])) lines_ok = 1'b0;
        for (int x = 0; x < 4; x++) begin
            if (st_valid[x] && !st_last[x]) begin
                if (!st_read[x] || !st_split[x]) lines_ok = 1'b0;
                if (x == 3) begin
                    if (st_tag[x] != entry_tag[rpl_ptr[LQ_IDX_W-1:0]]) lines_ok = 1'b0;
                end else if (!(st_valid[x+1] && st_last[x+1] && st_read[x+1] && st_split[x+1] &&
                               (st_tag[x+1] == st_tag[x]))) begin
                    lines_ok = 1'b0;
                end
            end
            if (st_valid[x] && st_last[x] && st_read[x] && st_split[x]) begin
                if (x < 2) begin
                    if (!lo_hit) lines_ok = 1'b0;
                end else if (!(st_valid[x-1] && !st_last[x-1] && (st_tag[x-1] == st_tag[x]))) begin
                    lines_ok = 1'b0;
                end
            end
        end

        // Stamps of a checked load run behind their counters unless a wrap
        // was recorded. Ops done at the head are skipped, because no stamps
        // are written for them and their fields keep an earlier load's values.
        stamps_ok = 1'b1;
        for (int k = 0; k < 4; k++) begin
            if (win_valid[k] && win_done[k] && !win_nocheck[k] && !win_wrapped[k]) begin
                if (win_snoop0[k*EPOCH_W+:EPOCH_W] > snoop_epochs[win_bucket0[k*BKT_W+:BKT_W]*EPOCH_W+:EPOCH_W])
                    stamps_ok = 1'b0;
                if (win_snoop1[k*EPOCH_W+:EPOCH_W] > snoop_epochs[win_bucket1[k*BKT_W+:BKT_W]*EPOCH_W+:EPOCH_W])
                    stamps_ok = 1'b0;
                if (win_fill[k*EPOCH_W+:EPOCH_W] > fill_epoch)
                    stamps_ok = 1'b0;
                if (win_rpl[k*EPOCH_W+:EPOCH_W] > rpl_epoch)
                    stamps_ok = 1'b0;
            end
        end
    end

    a_prog_pointers :
    assert property (@(posedge clk) disable iff (rst) pointers_ok);
    a_prog_sq_order :
    assert property (@(posedge clk) disable iff (rst) !flush_valid && !flush_last |-> sq_order_ok);
    a_prog_done :
    assert property (@(posedge clk) disable iff (rst) !flush_valid && !flush_last |-> done_ok);
    a_prog_stamps :
    assert property (@(posedge clk) disable iff (rst) stamps_ok);
    a_prog_in_flight :
    assert property (@(posedge clk) disable iff (rst) (calm >= 8) |-> in_flight_ok);
    a_prog_lines :
    assert property (@(posedge clk) disable iff (rst) (calm >= 8) |-> lines_ok);

    // ========================================================================
    // Reads, squash and flush
    // ========================================================================
    a_prog_answer :
    assert property (@(posedge clk) disable iff (rst)
        (calm >= 8) |-> (!(s1_valid && s1_read) || $past(rpl_issue)) &&
                        (!(s2_valid && s2_read) || resp_valid) && (!(s3_valid && s3_read) || s3_hit));
    a_prog_hold :
    assert property (@(posedge clk) disable iff (rst)
        (hold != 2'b00) |-> $past(s3_stop && s3_read) || ($past(hold) != 2'b00));
    a_prog_late :
    assert property (@(posedge clk) disable iff (rst)
        late_valid && !flush_valid && !flush_last |->
            !busy && !wait_flush && (rpl_ptr == chk_ptr) && (chk_ptr != tail_ptr) &&
            (late_tag == entry_tag[chk_ptr[LQ_IDX_W-1:0]]));
    a_prog_squash_flush :
    assert property (@(posedge clk) disable iff (rst)
        wait_flush |-> !busy && !late_valid && ($past(squash_valid) || $past(wait_flush)));
    a_prog_squash_tag :
    assert property (@(posedge clk) disable iff (rst)
        squash_last && !flush_last |->
            (rpl_ptr == chk_ptr) && (entry_tag[at(chk_ptr, LQ_DEPTH - 1)] == $past(squash_tag)));

    // ========================================================================
    // Wait of the entry at chk_ptr against the steps left
    // ========================================================================
    logic [LQ_PTR_W-1:0] chk_last;
    logic                head_ready;
    logic                moved;
    logic                void_wait;
    logic                counted;
    logic                head_stage_ok;
    logic                stop_last;
    logic                relook_reg;
    logic                relook;
    int unsigned         lookup;
    int unsigned         wait_count;

    assign head_ready = (chk_ptr != tail_ptr) && entry_done[chk_ptr[LQ_IDX_W-1:0]] &&
                        (sq_head_ptr == entry_sq_pos[chk_ptr[LQ_IDX_W-1:0]]);
    assign moved      = (chk_ptr != chk_last);
    assign counted    = !void_wait && !rule_broken && (calm >= 8) && head_ready && !moved;

    // A flagged load sent back by a stop at compare while the address check
    // is on is decided only after a new lookup, because the read pointer has
    // left its old result behind. Each later step may come that much later.
    assign relook = relook_reg ||
                    (stop_last && achk_en && (rpl_ptr == chk_ptr) && win_valid[0] && win_unres[0]);
    assign lookup = relook ? LOOKUP : 0;

    always_ff @(posedge clk) begin
        if (rst) begin
            chk_last   <= '0;
            void_wait  <= 1'b0;
            stop_last  <= 1'b0;
            relook_reg <= 1'b0;
            wait_count <= 0;
        end else begin
            chk_last  <= chk_ptr;
            stop_last <= s3_stop;
            if (!head_ready || moved) begin
                wait_count <= head_ready ? 1 : 0;
                void_wait  <= rule_broken;
                relook_reg <= 1'b0;
            end else begin
                wait_count <= wait_count + 1;
                void_wait  <= void_wait || rule_broken;
                relook_reg <= relook;
            end
        end
    end

    always_comb begin
        head_stage_ok = 1'b1;
        for (int x = 0; x < 4; x++) begin
            if (st_valid[x] && st_last[x] && (st_tag[x] == entry_tag[chk_ptr[LQ_IDX_W-1:0]])) begin
                if (wait_count > (st_read[x] ? 9 + lookup : 3) - x) head_stage_ok = 1'b0;
            end
        end
    end

    a_prog_wait_stage :
    assert property (@(posedge clk) disable iff (rst) counted |-> head_stage_ok);
    a_prog_wait_first :
    assert property (@(posedge clk) disable iff (rst)
        counted && lo_sent && (rpl_ptr == chk_ptr) |-> (wait_count <= 5 + lookup));
    a_prog_wait_idle :
    assert property (@(posedge clk) disable iff (rst)
        counted && !busy && !late_valid |-> (wait_count <= 4 + lookup));
    a_prog_wait_late :
    assert property (@(posedge clk) disable iff (rst)
        counted && late_valid |-> (wait_count <= 10 + lookup));

endmodule

bind nb_lsu nb_lsu_progress_sva #(
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_PTR_W(SQ_PTR_W),
    .EPOCH_W (EPOCH_W)
) u_progress_sva (
    .clk           (clk),
    .rst           (rst),
    .filter        (u_replay.filter),
    .achk_en       (u_replay.achk_en),
    .head_ptr      (lq_head_ptr),
    .tail_ptr      (lq_tail_ptr),
    .sq_head_ptr   (sq_head_ptr),
    .sq_tail_ptr   (sq_tail_ptr),
    .flush_valid   (s_flush_valid),
    .squash_valid  (m_squash_valid),
    .squash_tag    (m_squash_tag),
    .entry_valid   (u_load_queue.u_entries.valid_reg),
    .entry_done    (u_load_queue.u_entries.entry_done),
    .entry_tag     (u_load_queue.u_entries.tag_reg),
    .entry_sq_pos  (u_load_queue.u_entries.sq_pos_reg),
    .chk_ptr       (u_replay.chk_ptr),
    .rpl_ptr       (u_replay.rpl_ptr),
    .rq_valid      (u_replay.rq_valid_reg),
    .rq_last       (u_replay.rq_last_reg),
    .rq_read       (u_replay.rq_read_reg),
    .rq_info       (u_replay.rq_info_reg),
    .s1_valid      (u_replay.s1_valid_reg),
    .s1_last       (u_replay.s1_last_reg),
    .s1_read       (u_replay.s1_read_reg),
    .s1_info       (u_replay.s1_info_reg),
    .s2_valid      (u_replay.s2_valid_reg),
    .s2_last       (u_replay.s2_last_reg),
    .s2_read       (u_replay.s2_read_reg),
    .s2_info       (u_replay.s2_info_reg),
    .s3_valid      (u_replay.s3_valid_reg),
    .s3_read       (u_replay.s3_read_reg),
    .s3_info       (u_replay.s3_info_reg),
    .s3_hit        (u_replay.s3_hit_reg),
    .s3_stop       (u_replay.s3_stop),
    .lo_sent       (u_replay.lo_sent_reg),
    .lo_hit        (u_replay.lo_hit_reg),
    .hold          (u_replay.hold_reg),
    .late_valid    (u_replay.late_valid_reg),
    .late_tag      (u_replay.late_tag_reg),
    .wait_flush    (u_replay.wait_flush_reg),
    .rpl_issue     (u_replay.rpl_issue),
    .resp_valid    (u_replay.m_rp_resp_valid),
    .resp_code     (u_replay.m_rp_resp_code),
    .hop_rd_valid  (u_replay.hop_rd_valid),
    .hop_late_valid(u_replay.hop_late_valid),
    .win_valid     (u_replay.win_valid),
    .win_done      (u_replay.win_done),
    .win_nocheck   (u_replay.win_nocheck),
    .win_unres     (u_replay.win_unres),
    .win_wrapped   (u_replay.win_wrapped),
    .win_snoop0    (u_replay.win_snoop0),
    .win_snoop1    (u_replay.win_snoop1),
    .win_bucket0   (u_replay.win_bucket0),
    .win_bucket1   (u_replay.win_bucket1),
    .win_fill      (u_replay.win_fill),
    .win_rpl       (u_replay.win_rpl),
    .snoop_epochs  (u_replay.snoop_epochs),
    .fill_epoch    (u_replay.fill_epoch),
    .rpl_epoch     (u_replay.rpl_epoch)
);
