// ============================================================================
// nb_lsu_load_queue_chk.sv : load queue order and state checks
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_queue_chk #(
    parameter LQ_DEPTH = 96,
    parameter SQ_DEPTH = 64,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1,
    parameter SQ_PTR_W = SQ_IDX_W + 1
) (
    input logic                  clk,
    input logic                  rst,
    input logic [  LQ_PTR_W-1:0] head_ptr,
    input logic [  LQ_PTR_W-1:0] tail_ptr,
    input logic [  SQ_PTR_W-1:0] sq_head_ptr,
    input logic [           1:0] wr_valid,
    input logic [2*LQ_IDX_W-1:0] wr_idx,
    input logic [           1:0] rei_valid,
    input logic [2*LQ_IDX_W-1:0] rei_idx,
    input logic [  LQ_DEPTH-1:0] valid_reg,
    input logic [           1:0] exe_reg    [0:LQ_DEPTH-1],
    input logic [  LQ_PTR_W-1:0] ord_ptr_reg,
    input logic                  recover,
    input logic [  LQ_DEPTH-1:0] remove,
    input logic [  LQ_DEPTH-1:0] commit_hit,
    input logic                  hd_valid,
    input logic                  hd_wait,
    input logic                  hd_fault,
    input logic                  hop_done
);

    localparam logic [1:0] EXE_WOKEN = 2'd2;
    localparam logic [1:0] EXE_DONE = 2'd3;

    // ========================================================================
    // Pointer arithmetic
    // ========================================================================
    function automatic int unsigned lin(input logic [LQ_PTR_W-1:0] ptr);
        return ptr[LQ_IDX_W] * LQ_DEPTH + ptr[LQ_IDX_W-1:0];
    endfunction

    function automatic int unsigned span(input logic [LQ_PTR_W-1:0] a,
                                         input logic [LQ_PTR_W-1:0] b);
        return (lin(a) + 2 * LQ_DEPTH - lin(b)) % (2 * LQ_DEPTH);
    endfunction

    // ========================================================================
    // Derived vectors
    // ========================================================================
    logic [LQ_DEPTH-1:0] in_queue;
    logic [LQ_DEPTH-1:0] before_ord;
    logic                ord_ok;
    logic                ord_inside;
    logic [         1:0] wr_ok;
    logic [         1:0] rei_ok;

    always_comb begin
        int unsigned used;
        int unsigned held;
        int unsigned passed;
        // the tail moves back in the cycle after a flush
        used       = span(tail_ptr, head_ptr);
        held       = recover ? $countones(valid_reg) : used;
        passed     = span(ord_ptr_reg, head_ptr);
        ord_inside = (used <= LQ_DEPTH) && (passed <= used);
        ord_ok     = 1'b1;
        for (int i = 0; i < LQ_DEPTH; i++) begin
            int unsigned offset;
            offset        = (i + LQ_DEPTH - head_ptr[LQ_IDX_W-1:0]) % LQ_DEPTH;
            in_queue[i]   = (offset < held);
            before_ord[i] = (offset < passed);
            if (before_ord[i] && (exe_reg[i] != EXE_DONE)) begin
                ord_ok = 1'b0;
            end
        end
        for (int p = 0; p < 2; p++) begin
            wr_ok[p] = valid_reg[wr_idx[p*LQ_IDX_W+:LQ_IDX_W]];
            rei_ok[p] = valid_reg[rei_idx[p*LQ_IDX_W+:LQ_IDX_W]] &&
                        (exe_reg[rei_idx[p*LQ_IDX_W+:LQ_IDX_W]] == EXE_WOKEN);
        end
    end

    // ========================================================================
    // Properties
    // ========================================================================
    // program order: valid entries are exactly [head, tail)
    a_order :
    assert property (@(posedge clk) disable iff (rst) valid_reg == in_queue);

    a_write_valid0 :
    assert property (@(posedge clk) disable iff (rst) wr_valid[0] |-> wr_ok[0]);
    a_write_valid1 :
    assert property (@(posedge clk) disable iff (rst) wr_valid[1] |-> wr_ok[1]);

    a_write_distinct :
    assert property (@(posedge clk) disable iff (rst)
        (&wr_valid) |-> (wr_idx[0+:LQ_IDX_W] != wr_idx[LQ_IDX_W+:LQ_IDX_W]));

    a_reissue_woken0 :
    assert property (@(posedge clk) disable iff (rst) rei_valid[0] |-> rei_ok[0]);
    a_reissue_woken1 :
    assert property (@(posedge clk) disable iff (rst) rei_valid[1] |-> rei_ok[1]);

    a_ord_inside :
    assert property (@(posedge clk) disable iff (rst) ord_inside);
    a_ord_executed :
    assert property (@(posedge clk) disable iff (rst) recover || ord_ok);

    // store leave detection relies on a head step of at most one entry
    logic [SQ_PTR_W-1:0] sq_head_last;
    logic                sq_step_ok;

    always_ff @(posedge clk) begin
        if (rst) sq_head_last <= '0;
        else sq_head_last <= sq_head_ptr;
    end

    assign sq_step_ok = (sq_head_ptr == sq_head_last) ||
        (sq_head_ptr[SQ_IDX_W-1:0] == SQ_IDX_W'((sq_head_last[SQ_IDX_W-1:0] + 1) % SQ_DEPTH));

    a_sq_head_step :
    assert property (@(posedge clk) disable iff (rst) sq_step_ok);

    // head-op completion only for an op the head-op unit can run
    a_hop_head :
    assert property (@(posedge clk) disable iff (rst) hop_done |-> hd_valid && (hd_wait || hd_fault));

    // done entries stay done until committed or flushed
    for (genvar g = 0; g < LQ_DEPTH; g++) begin : g_entry
        a_done_kept :
        assert property (@(posedge clk) disable iff (rst)
            (valid_reg[g] && (exe_reg[g] == EXE_DONE) && !remove[g] && !commit_hit[g])
            |=> (valid_reg[g] && (exe_reg[g] == EXE_DONE)));
    end

endmodule

bind nb_lsu_load_queue nb_lsu_load_queue_chk #(
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
) u_load_queue_chk (
    .clk        (clk),
    .rst        (rst),
    .head_ptr   (head_ptr),
    .tail_ptr   (tail_ptr),
    .sq_head_ptr(sq_head_ptr),
    .wr_valid   (wr_valid),
    .wr_idx     (wr_idx),
    .rei_valid  (rei_valid),
    .rei_idx    (rei_idx),
    .valid_reg  (u_entries.valid_reg),
    .exe_reg    (u_entries.exe_reg),
    .ord_ptr_reg(u_order.ord_ptr_reg),
    .recover    (u_order.recover_reg),
    .remove     (u_entries.remove),
    .commit_hit (u_entries.commit_hit),
    .hd_valid   (hd_valid),
    .hd_wait    (hd_wait),
    .hd_fault   (hd_fault),
    .hop_done   (hop_done)
);
