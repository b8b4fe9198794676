// ============================================================================
// nb_lsu_store_window_chk.sv : store numbering and granule table rules
// ============================================================================

module nb_lsu_store_window_chk #(
    parameter SEQ_W      = 16,
    parameter GRAN_SET_W = 6,
    parameter GRAN_TAG_W = 39,
    parameter GRAN_SETS  = 64,
    parameter GRAN_WAYS  = 128
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  drain,
    input logic                  drn_fire,
    input logic                  seq_wrap,
    input logic [           7:0] gran_written,
    input logic [           2:0] gran_first,
    input logic [           2:0] gran_last,
    input logic                  wr_en,
    input logic [GRAN_SET_W-1:0] wr_set_a,
    input logic [GRAN_SET_W-1:0] wr_set_b,
    input logic [GRAN_TAG_W-1:0] wr_tag,
    input logic [           7:0] bytes_a,
    input logic [           7:0] bytes_b,
    input logic [     SEQ_W-1:0] seq_reg,
    input logic [     SEQ_W-1:0] seq_last_reg,
    input logic [ GRAN_WAYS-1:0] way_valid_reg,
    input logic [GRAN_TAG_W-1:0] way_tag_reg     [0:GRAN_WAYS-1],
    input logic [     SEQ_W-1:0] way_num_reg     [0:GRAN_WAYS-1],
    input logic [           7:0] way_bytes_reg   [0:GRAN_WAYS-1],
    input logic [ GRAN_SETS-1:0] set_last_reg,
    input logic [ GRAN_SETS-1:0] evict_valid_reg,
    input logic [     SEQ_W-1:0] evict_num_reg   [0:GRAN_SETS-1]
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
    // a store pass writes one granule or two neighbours of its line, and two
    // neighbours fall in different sets
    a_two_neighbours :
    assert property (@(posedge clk) disable iff (rst) wr_en |-> ($countones(
        gran_written
    ) <= 2) && ((gran_first == gran_last) || (gran_last == gran_first + 3'd1)));
    a_two_sets :
    assert property (@(posedge clk) disable iff (rst) wr_en && (gran_first != gran_last) |-> (wr_set_a != wr_set_b));
    a_bytes_written :
    assert property (@(posedge clk) disable iff (rst) wr_en |-> (bytes_a != 8'h00) && (bytes_b != 8'h00));

    // after a write its granule sits in a way of its set with the cycle's
    // number and at least the bytes just written
    logic                  last_write;
    logic [GRAN_SET_W-1:0] last_set_a;
    logic [GRAN_SET_W-1:0] last_set_b;
    logic [GRAN_TAG_W-1:0] last_tag;
    logic [     SEQ_W-1:0] last_number;
    logic [           7:0] last_bytes_a;
    logic [           7:0] last_bytes_b;
    logic                  held_a;
    logic                  held_b;

    always_ff @(posedge clk) begin
        last_write   <= !rst && wr_en && !seq_wrap;
        last_set_a   <= wr_set_a;
        last_set_b   <= wr_set_b;
        last_tag     <= wr_tag;
        last_number  <= seq_reg;
        last_bytes_a <= bytes_a;
        last_bytes_b <= bytes_b;
    end

    always_comb begin
        held_a = 1'b0;
        held_b = 1'b0;
        for (int w = 0; w < 2; w++) begin
            if (way_valid_reg[2*last_set_a+w] && (way_tag_reg[2*last_set_a+w] == last_tag) &&
                (way_num_reg[2*last_set_a+w] == last_number) &&
                ((way_bytes_reg[2*last_set_a+w] & last_bytes_a) == last_bytes_a)) held_a = 1'b1;
            if (way_valid_reg[2*last_set_b+w] && (way_tag_reg[2*last_set_b+w] == last_tag) &&
                (way_num_reg[2*last_set_b+w] == last_number) &&
                ((way_bytes_reg[2*last_set_b+w] & last_bytes_b) == last_bytes_b)) held_b = 1'b1;
        end
    end

    a_write_a_kept :
    assert property (@(posedge clk) disable iff (rst) last_write |-> held_a);
    a_write_b_kept :
    assert property (@(posedge clk) disable iff (rst) last_write |-> held_b);

    // the wrap clears every way and evicted number, also one written in the
    // same cycle
    a_clear_on_wrap :
    assert property (@(posedge clk) disable iff (rst) seq_wrap |=> (way_valid_reg == '0) && (evict_valid_reg == '0));
    a_empty_after_reset :
    assert property (@(posedge clk) $past(rst) && !rst |-> (way_valid_reg == '0) && (evict_valid_reg == '0));

    // ========================================================================
    // Set invariants
    // ========================================================================
    // Every number was written since the last wrap, so none is above the
    // counter. The evicted number is never younger than a valid way of its
    // set, and the way written last holds a number no older than the other,
    // so an eviction never moves the evicted number back. A tag is held by
    // one way at most.
    logic number_ahead;
    logic evict_ahead;
    logic last_older;
    logic tag_twice;

    always_comb begin
        number_ahead = 1'b0;
        evict_ahead  = 1'b0;
        last_older   = 1'b0;
        tag_twice    = 1'b0;
        for (int e = 0; e < GRAN_SETS; e++) begin
            for (int w = 0; w < 2; w++) begin
                if (way_valid_reg[2*e+w] && (way_num_reg[2*e+w] > seq_reg)) number_ahead = 1'b1;
                if (evict_valid_reg[e] && way_valid_reg[2*e+w] && (evict_num_reg[e] > way_num_reg[2*e+w]))
                    evict_ahead = 1'b1;
            end
            if (evict_valid_reg[e] && (evict_num_reg[e] > seq_reg)) number_ahead = 1'b1;
            if (way_valid_reg[2*e] && way_valid_reg[2*e+1]) begin
                if (way_num_reg[2*e+set_last_reg[e]] < way_num_reg[2*e+!set_last_reg[e]]) last_older = 1'b1;
                if (way_tag_reg[2*e] == way_tag_reg[2*e+1]) tag_twice = 1'b1;
            end
        end
    end

    a_numbers_behind_counter :
    assert property (@(posedge clk) disable iff (rst) !number_ahead);
    a_evicted_not_younger :
    assert property (@(posedge clk) disable iff (rst) !evict_ahead);
    a_last_is_youngest :
    assert property (@(posedge clk) disable iff (rst) !last_older);
    a_tag_once :
    assert property (@(posedge clk) disable iff (rst) !tag_twice);

endmodule

bind nb_lsu_store_window nb_lsu_store_window_chk #(
    .SEQ_W     (SEQ_W),
    .GRAN_SET_W(GRAN_SET_W),
    .GRAN_TAG_W(GRAN_TAG_W),
    .GRAN_SETS (GRAN_SETS),
    .GRAN_WAYS (GRAN_WAYS)
) u_store_window_chk (
    .clk            (clk),
    .rst            (rst),
    .drain          (drain),
    .drn_fire       (drn_fire),
    .seq_wrap       (seq_wrap),
    .gran_written   (gran_written),
    .gran_first     (gran_first),
    .gran_last      (gran_last),
    .wr_en          (wr_en),
    .wr_set_a       (wr_set_a),
    .wr_set_b       (wr_set_b),
    .wr_tag         (wr_tag),
    .bytes_a        (bytes_a),
    .bytes_b        (bytes_b),
    .seq_reg        (seq_reg),
    .seq_last_reg   (seq_last_reg),
    .way_valid_reg  (way_valid_reg),
    .way_tag_reg    (way_tag_reg),
    .way_num_reg    (way_num_reg),
    .way_bytes_reg  (way_bytes_reg),
    .set_last_reg   (set_last_reg),
    .evict_valid_reg(evict_valid_reg),
    .evict_num_reg  (evict_num_reg)
);
