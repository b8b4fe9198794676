// ============================================================================
// tb_store_queue.sv : store queue benches at full and four-entry depth
// ============================================================================

module tb_store_queue;

    bit full_done;
    bit small_done;

    tb_store_queue_bench #(
        .DEPTH(64)
    ) u_full (
        .done(full_done)
    );

    tb_store_queue_bench #(
        .DEPTH(4)
    ) u_small (
        .done(small_done)
    );

    initial begin
        wait (full_done && small_done);
        $display("PASS tb_store_queue");
        $finish;
    end

endmodule
