// ============================================================================
// nb_lsu_load_queue_order.v : load queue ordering pointer
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_queue_order #(
    parameter LQ_DEPTH = 96,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH),
    parameter LQ_PTR_W = LQ_IDX_W + 1
) (
    input wire clk,
    input wire rst,

    // pointers and flush
    input wire [LQ_PTR_W-1:0] head_ptr,
    input wire [LQ_PTR_W-1:0] tail_ptr,
    input wire                flush_valid,
    input wire [  LQ_IDX_W:0] keep_count,
    input wire [LQ_PTR_W-1:0] new_tail,

    // executed entries and this cycle's completions
    input wire [  LQ_DEPTH-1:0] entry_done,
    input wire [           1:0] wr_exec,
    input wire [2*LQ_IDX_W-1:0] wr_idx,
    input wire                  hop_done,
    input wire [  LQ_IDX_W-1:0] head_at,

    // in-order flag of each done write
    output wire [1:0] wr_reord
);

    // ========================================================================
    // Constants
    // ========================================================================
    localparam [LQ_IDX_W:0] LQ_SIZE = LQ_DEPTH[LQ_IDX_W:0];
    localparam LQ_PADDED = 1 << LQ_IDX_W;

    // ========================================================================
    // Pointer arithmetic
    // ========================================================================
    function automatic [LQ_PTR_W-1:0] lq_ptr_add;
        input [LQ_PTR_W-1:0] ptr;
        input [LQ_IDX_W:0] count;
        reg [LQ_IDX_W:0] sum;
        begin
            sum = {1'b0, ptr[LQ_IDX_W-1:0]} + count;
            if (sum >= LQ_SIZE) begin
                lq_ptr_add = {~ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0] - LQ_SIZE[LQ_IDX_W-1:0]};
            end else begin
                lq_ptr_add = {ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
            end
        end
    endfunction

    function automatic [LQ_IDX_W-1:0] lq_idx_at;
        input [LQ_IDX_W-1:0] idx;
        input [LQ_IDX_W:0] count;
        reg [LQ_IDX_W:0] sum;
        begin
            sum = {1'b0, idx} + count;
            if (sum >= LQ_SIZE) begin
                lq_idx_at = sum[LQ_IDX_W-1:0] - LQ_SIZE[LQ_IDX_W-1:0];
            end else begin
                lq_idx_at = sum[LQ_IDX_W-1:0];
            end
        end
    endfunction

    // Entries from b up to a, for a no more than one queue ahead of b
    function automatic [LQ_IDX_W:0] lq_ptr_dist;
        input [LQ_PTR_W-1:0] a;
        input [LQ_PTR_W-1:0] b;
        begin
            if (a[LQ_IDX_W] == b[LQ_IDX_W]) begin
                lq_ptr_dist = {1'b0, a[LQ_IDX_W-1:0]} - {1'b0, b[LQ_IDX_W-1:0]};
            end else begin
                lq_ptr_dist = {1'b0, a[LQ_IDX_W-1:0]} + LQ_SIZE - {1'b0, b[LQ_IDX_W-1:0]};
            end
        end
    endfunction

    // ========================================================================
    // L3 write index
    // ========================================================================
    reg [LQ_IDX_W-1:0] wr_at[0:1];

    always @* begin : wr_index
        integer p;
        for (p = 0; p < 2; p = p + 1) begin
            wr_at[p] = wr_idx[p*LQ_IDX_W+:LQ_IDX_W];
        end
    end

    // ========================================================================
    // Done flags padded to every index value
    // ========================================================================
    // Indices past the last entry read as not done. With a depth that is not
    // a power of two, a select past the end would be unknown in simulation
    // and free in synthesis.
    wire [LQ_PADDED-1:0] padded_done;

    assign padded_done[LQ_DEPTH-1:0] = entry_done;

    generate
        if (LQ_PADDED > LQ_DEPTH) begin : g_pad
            assign padded_done[LQ_PADDED-1:LQ_DEPTH] = {(LQ_PADDED - LQ_DEPTH) {1'b0}};
        end
    endgenerate

    // ========================================================================
    // Ordering pointer
    // ========================================================================
    reg  [LQ_PTR_W-1:0] ord_ptr_reg;
    reg                 recover_reg;
    reg  [LQ_PTR_W-1:0] ord_ptr_next;
    reg  [LQ_IDX_W-1:0] ord_idx                                       [0:3];
    reg  [         3:0] ord_old;
    reg  [         3:0] ord_exec;
    reg  [         3:0] ord_exec_pipe                                 [0:1];
    reg  [  LQ_IDX_W:0] ord_step;
    reg  [         1:0] wr_reord_r;
    reg                 ord_run;
    reg  [         3:0] ord_run_pipe                                  [0:1];
    wire [  LQ_IDX_W:0] ord_room = lq_ptr_dist(tail_ptr, ord_ptr_reg);

    always @* begin : ord_comb
        integer k;
        integer p;
        for (k = 0; k < 4; k = k + 1) begin
            ord_idx[k] = lq_idx_at(ord_ptr_reg[LQ_IDX_W-1:0], k[LQ_IDX_W:0]);
            ord_old[k] = padded_done[ord_idx[k]];
            ord_exec_pipe[0][k] = wr_exec[0] && (wr_at[0] == ord_idx[k]);
            ord_exec_pipe[1][k] = wr_exec[1] && (wr_at[1] == ord_idx[k]);
            ord_exec[k]         = (k < ord_room) &&
                                  (ord_old[k] || ord_exec_pipe[0][k] || ord_exec_pipe[1][k] ||
                                   (hop_done && (head_at == ord_idx[k])));
        end

        // leading executed entries, this cycle's writes included
        ord_step = {(LQ_IDX_W + 1) {1'b0}};
        ord_run  = 1'b1;
        for (k = 0; k < 4; k = k + 1) begin
            ord_run = ord_run && ord_exec[k];
            if (ord_run) begin
                ord_step = ord_step + 1'b1;
            end
        end

        // Pulled back in the cycle after a flush, when the kept entries are
        // counted. Removed entries are no longer done by then, so the pointer
        // cannot pass them again.
        ord_ptr_next = lq_ptr_add(ord_ptr_reg, ord_step);
        if (recover_reg && (lq_ptr_dist(ord_ptr_next, head_ptr) > keep_count)) begin
            ord_ptr_next = new_tail;
        end

        // A done write is in order when every entry from the ordering
        // pointer up to it has executed, counting a done write of the other
        // pipe in the same cycle. A head op completing now does not count,
        // and a write more than three entries past the pointer is taken as
        // reordered.
        for (p = 0; p < 2; p = p + 1) begin
            ord_run_pipe[p][0] = 1'b1;
            for (k = 1; k < 4; k = k + 1) begin
                ord_run_pipe[p][k] = ord_run_pipe[p][k-1] &&
                                     (ord_old[k-1] || ord_exec_pipe[1-p][k-1]);
            end
            wr_reord_r[p] = 1'b1;
            for (k = 0; k < 4; k = k + 1) begin
                if ((wr_at[p] == ord_idx[k]) && ord_run_pipe[p][k]) begin
                    wr_reord_r[p] = 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            ord_ptr_reg <= {LQ_PTR_W{1'b0}};
            recover_reg <= 1'b0;
        end else begin
            ord_ptr_reg <= ord_ptr_next;
            recover_reg <= flush_valid;
        end
    end

    assign wr_reord = wr_reord_r;

endmodule
