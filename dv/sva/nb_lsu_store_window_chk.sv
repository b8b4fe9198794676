// ============================================================================
// nb_lsu_store_window_chk.sv : store numbering and granule table rules
// ============================================================================

module nb_lsu_store_window_chk #(
    parameter SEQ_W        = 16,
    parameter GRAN_SET_W   = 8,
    parameter GRAN_ENTRIES = 256
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    drain,
    input logic                    drn_fire,
    input logic                    seq_wrap,
    input logic [             7:0] gran_written,
    input logic [             2:0] gran_first,
    input logic [             2:0] gran_last,
    input logic                    wr_en,
    input logic [  GRAN_SET_W-1:0] wr_idx_a,
    input logic [  GRAN_SET_W-1:0] wr_idx_b,
    input logic [             7:0] bytes_a,
    input logic [             7:0] bytes_b,
    input logic [       SEQ_W-1:0] seq_reg,
    input logic [       SEQ_W-1:0] seq_last_reg,
    input logic [GRAN_ENTRIES-1:0] tbl_valid_reg,
    input logic [       SEQ_W-1:0] tbl_num_reg  [0:GRAN_ENTRIES-1],
    input logic [             7:0] tbl_bytes_reg[0:GRAN_ENTRIES-1]
);

    // ========================================================================
    // Sequence counter
    // ========================================================================
    a_drain_is_a_pass :
    assert property (@(posedge clk) disable iff (rst) drain |-> drn_fire);
    a_seq_steps_on_drain :
    assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> seq_reg == $past(seq_reg) + SEQ_W'($past(drain)));
    a_seq_last :
    assert property (@(posedge clk) disable iff (rst) seq_last_reg == seq_reg - SEQ_W'(1));
    a_wrap_at_last :
    assert property (@(posedge clk) disable iff (rst) seq_wrap == (drain && (&seq_reg)));

    // ========================================================================
    // Table writes
    // ========================================================================
    // a store pass writes one granule or two neighbours of its line
    a_two_neighbours :
    assert property (@(posedge clk) disable iff (rst) wr_en |-> ($countones(
        gran_written
    ) <= 2) && ((gran_first == gran_last) || (gran_last == gran_first + 3'd1)));

    // both writes of a cycle leave the entry holding the cycle's number
    a_write_a_kept :
    assert property (@(posedge clk) disable iff (rst) wr_en && !seq_wrap |=> tbl_valid_reg[$past(
        wr_idx_a
    )] && (tbl_num_reg[$past(
        wr_idx_a
    )] == $past(
        seq_reg
    )));
    a_write_b_kept :
    assert property (@(posedge clk) disable iff (rst) wr_en && !seq_wrap |=> tbl_valid_reg[$past(
        wr_idx_b
    )] && (tbl_num_reg[$past(
        wr_idx_b
    )] == $past(
        seq_reg
    )));

    // an entry holds at least the bytes just written to it
    a_bytes_a_kept :
    assert property (@(posedge clk) disable iff (rst) wr_en && !seq_wrap |=> ((tbl_bytes_reg[$past(
        wr_idx_a
    )] & $past(
        bytes_a
    )) == $past(
        bytes_a
    )));
    a_bytes_b_kept :
    assert property (@(posedge clk) disable iff (rst) wr_en && !seq_wrap |=> ((tbl_bytes_reg[$past(
        wr_idx_b
    )] & $past(
        bytes_b
    )) == $past(
        bytes_b
    )));
    a_bytes_written :
    assert property (@(posedge clk) disable iff (rst) wr_en |-> (bytes_a != 8'h00) && (bytes_b != 8'h00));

    // the wrap clears every entry, also one written in the same cycle
    a_clear_on_wrap :
    assert property (@(posedge clk) disable iff (rst) seq_wrap |=> (tbl_valid_reg == '0));
    a_empty_after_reset :
    assert property (@(posedge clk) $past(rst) && !rst |-> (tbl_valid_reg == '0));

    // ========================================================================
    // Numbering invariant
    // ========================================================================
    // Every valid entry was written since the last wrap, so its number is
    // never above the counter. Without the clear on wrap an old entry would
    // read as a recent store.
    logic number_ahead;

    always_comb begin
        number_ahead = 1'b0;
        for (int i = 0; i < GRAN_ENTRIES; i++) begin
            if (tbl_valid_reg[i] && (tbl_num_reg[i] > seq_reg)) number_ahead = 1'b1;
        end
    end

    a_numbers_behind_counter :
    assert property (@(posedge clk) disable iff (rst) !number_ahead);

endmodule

bind nb_lsu_store_window nb_lsu_store_window_chk #(
    .SEQ_W       (SEQ_W),
    .GRAN_SET_W  (GRAN_SET_W),
    .GRAN_ENTRIES(GRAN_ENTRIES)
) u_store_window_chk (
    .clk          (clk),
    .rst          (rst),
    .drain        (drain),
    .drn_fire     (drn_fire),
    .seq_wrap     (seq_wrap),
    .gran_written (gran_written),
    .gran_first   (gran_first),
    .gran_last    (gran_last),
    .wr_en        (wr_en),
    .wr_idx_a     (wr_idx_a),
    .wr_idx_b     (wr_idx_b),
    .bytes_a      (bytes_a),
    .bytes_b      (bytes_b),
    .seq_reg      (seq_reg),
    .seq_last_reg (seq_last_reg),
    .tbl_valid_reg(tbl_valid_reg),
    .tbl_num_reg  (tbl_num_reg),
    .tbl_bytes_reg(tbl_bytes_reg)
);
