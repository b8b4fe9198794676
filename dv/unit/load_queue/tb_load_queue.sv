// ============================================================================
// tb_load_queue.sv : load queue unit test at two depths
// ============================================================================

module tb_load_queue;

    logic clk;
    logic rst;
    logic finished_full;
    logic finished_small;
    int   errors_full;
    int   errors_small;

    initial clk = 1'b0;
    always #5 clk = ~clk;

    initial begin
        rst = 1'b1;
        repeat (4) @(posedge clk);
        #1 rst = 1'b0;
    end

    // default size and the four-entry size of the formal runs
    tb_load_queue_env #(
        .LQ_DEPTH(96),
        .SQ_DEPTH(64),
        .EPOCH_W (8),
        .CYCLES  (20000),
        .SEED    (1)
    ) u_full (
        .clk     (clk),
        .rst     (rst),
        .finished(finished_full),
        .errors  (errors_full)
    );

    // the small size also takes the narrowest granule set index
    tb_load_queue_env #(
        .LQ_DEPTH  (4),
        .SQ_DEPTH  (4),
        .EPOCH_W   (3),
        .CYCLES    (20000),
        .SEED      (2),
        .GRAN_SET_W(3)
    ) u_small (
        .clk     (clk),
        .rst     (rst),
        .finished(finished_small),
        .errors  (errors_small)
    );

    initial begin
        wait (finished_full && finished_small);
        if ((errors_full != 0) || (errors_small != 0)) begin
            $fatal(1, "FAIL load_queue: %0d and %0d errors", errors_full, errors_small);
        end
        $display("PASS load_queue");
        $finish;
    end

endmodule
