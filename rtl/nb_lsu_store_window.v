// ============================================================================
// nb_lsu_store_window.v : store numbering, granule table and window check
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_store_window #(
    parameter LQ_DEPTH   = 96,
    parameter SQ_DEPTH   = 64,
    parameter SEQ_W      = `NB_SEQ_W,
    parameter GRAN_SET_W = `NB_GRAN_SET_W,
    parameter GRAN_TAG_W = `NB_GRAN_W - GRAN_SET_W,
    parameter LQ_IDX_W   = $clog2(LQ_DEPTH),
    parameter SQ_IDX_W   = $clog2(SQ_DEPTH),
    parameter LQ_PTR_W   = LQ_IDX_W + 1,
    parameter SQ_PTR_W   = SQ_IDX_W + 1
) (
    input wire clk,
    input wire rst,

    // store queue drain
    input  wire                      drain,
    input  wire                      drn_fire,
    input  wire                      drn_writes,
    input  wire [    `NB_LINE_W-1:0] drn_line,
    input  wire [`NB_LINE_BYTES-1:0] drn_mask,
    output wire                      seq_wrap,

    // pointers and flush
    input wire [LQ_PTR_W-1:0] rpl_ptr,
    input wire [SQ_PTR_W-1:0] sq_head_ptr,
    input wire                flush_valid,

    // window at the read pointer
    input wire [             3:0] win_ready,
    input wire [  4*SQ_PTR_W-1:0] win_sq_pos,
    input wire [  4*SQ_PTR_W-1:0] win_bound,
    input wire [4*GRAN_SET_W-1:0] win_gran0,
    input wire [4*GRAN_SET_W-1:0] win_gran1,
    input wire [             3:0] win_gran1_en,
    input wire [4*GRAN_TAG_W-1:0] win_tag0,
    input wire [4*GRAN_TAG_W-1:0] win_tag1,
    input wire [            15:0] first_bytes,

    // check result per window entry
    output wire [3:0] chk_valid,
    output wire [3:0] chk_hit
);

    // ========================================================================
    // Local parameters
    // ========================================================================
    localparam GRAN_SETS = 1 << GRAN_SET_W;
    localparam GRAN_WAYS = 2 * GRAN_SETS;
    localparam GRANS_PER_LINE = `NB_LINE_BYTES / 8;
    localparam GRAN_OFF_W = $clog2(GRANS_PER_LINE);
    localparam BLOCK_SH = $clog2(SQ_DEPTH);
    localparam GAP_W = (SEQ_W - BLOCK_SH >= 4) ? 4 : SEQ_W - BLOCK_SH;

    localparam [SEQ_W-1:0] SEQ_ONE = 1;
    localparam [SEQ_W-1:0] SEQ_LAST = {SEQ_W{1'b1}};
    localparam [LQ_IDX_W:0] LQ_SIZE = LQ_DEPTH[LQ_IDX_W:0];

    // Entries from b up to a, for a no more than one queue ahead of b
    function [LQ_IDX_W:0] lq_dist;
        input [LQ_PTR_W-1:0] a;
        input [LQ_PTR_W-1:0] b;
        begin
            if (a[LQ_IDX_W] == b[LQ_IDX_W]) begin
                lq_dist = {1'b0, a[LQ_IDX_W-1:0]} - {1'b0, b[LQ_IDX_W-1:0]};
            end else begin
                lq_dist = {1'b0, a[LQ_IDX_W-1:0]} + LQ_SIZE - {1'b0, b[LQ_IDX_W-1:0]};
            end
        end
    endfunction

    // Number n inside [base, last] on the circle of numbers
    function in_window;
        input [SEQ_W-1:0] n;
        input [SEQ_W-1:0] base;
        input [SEQ_W-1:0] last;
        input             no_wrap;
        begin
            in_window = no_wrap ? ((n >= base) && (n <= last)) : ((n >= base) || (n <= last));
        end
    endfunction

    // ========================================================================
    // Store sequence counter
    // ========================================================================
    reg  [SEQ_W-1:0] seq_reg;
    reg  [SEQ_W-1:0] seq_last_reg;
    wire             live;

    assign live     = !rst;
    assign seq_wrap = live && drain && (seq_reg == SEQ_LAST);

    // seq_last_reg tracks seq_reg - 1 so the window compare needs no adder
    always @(posedge clk) begin
        if (rst) begin
            seq_reg      <= {SEQ_W{1'b0}};
            seq_last_reg <= SEQ_LAST;
        end else if (drain) begin
            seq_reg      <= seq_reg + SEQ_ONE;
            seq_last_reg <= seq_reg;
        end
    end

    // ========================================================================
    // Granules written by a drain pass
    // ========================================================================
    reg  [GRANS_PER_LINE-1:0] gran_written;
    reg  [    GRAN_OFF_W-1:0] gran_first;
    reg  [    GRAN_OFF_W-1:0] gran_last;
    wire [               7:0] bytes_a;
    wire [               7:0] bytes_b;
    wire [    `NB_GRAN_W-1:0] wr_gran_a;
    wire [    `NB_GRAN_W-1:0] wr_gran_b;
    wire [    GRAN_SET_W-1:0] wr_set_a;
    wire [    GRAN_SET_W-1:0] wr_set_b;
    wire [    GRAN_TAG_W-1:0] wr_tag;
    wire                      wr_en;

    // A single store touches at most two neighbouring granules of its line
    always @(*) begin : b_granules
        integer g;

        gran_first = {GRAN_OFF_W{1'b0}};
        gran_last  = {GRAN_OFF_W{1'b0}};
        for (g = 0; g < GRANS_PER_LINE; g = g + 1) begin
            gran_written[g] = |drn_mask[g*8+:8];
        end
        for (g = GRANS_PER_LINE - 1; g >= 0; g = g - 1) begin
            if (gran_written[g]) begin
                gran_first = g[GRAN_OFF_W-1:0];
            end
        end
        for (g = 0; g < GRANS_PER_LINE; g = g + 1) begin
            if (gran_written[g]) begin
                gran_last = g[GRAN_OFF_W-1:0];
            end
        end
    end

    // GRAN_SET_W is at least the in-line granule bits, so both granules of a
    // pass share one tag and fall in different sets.
    assign bytes_a   = drn_mask[gran_first*8+:8];
    assign bytes_b   = drn_mask[gran_last*8+:8];
    assign wr_gran_a = {drn_line, gran_first};
    assign wr_gran_b = {drn_line, gran_last};
    assign wr_tag    = wr_gran_a[GRAN_SET_W+:GRAN_TAG_W];
    assign wr_en     = live && drn_fire && drn_writes && (|gran_written);

    nb_lsu_gran_hash #(
        .IDX_W(GRAN_SET_W)
    ) u_hash_a (
        .gran(wr_gran_a),
        .idx (wr_set_a)
    );

    nb_lsu_gran_hash #(
        .IDX_W(GRAN_SET_W)
    ) u_hash_b (
        .gran(wr_gran_b),
        .idx (wr_set_b)
    );

    // ========================================================================
    // Granule table
    // ========================================================================
    // Way w of set e sits at index 2*e + w.
    reg [ GRAN_WAYS-1:0] way_valid_reg;
    reg [GRAN_TAG_W-1:0] way_tag_reg     [0:GRAN_WAYS-1];
    reg [     SEQ_W-1:0] way_num_reg     [0:GRAN_WAYS-1];
    reg [           7:0] way_bytes_reg   [0:GRAN_WAYS-1];
    reg [ GRAN_SETS-1:0] set_last_reg;
    reg [ GRAN_SETS-1:0] evict_valid_reg;
    reg [     SEQ_W-1:0] evict_num_reg   [0:GRAN_SETS-1];

    // A write goes to the way holding its tag, else to a free way, else to
    // the way not written last, whose number then moves to the set's evicted
    // number. Numbers only grow between wraps, so the evicted number never
    // steps back, and a granule written inside a load's bound is either still
    // in its way or covered by that number.
    //
    // A way keeps the bytes written under its tag, merged over recent stores.
    // The bytes of an earlier store may be dropped only once it is at least
    // SQ_DEPTH numbers older than the new one, because no load still to be
    // checked can have a bound reaching back that far. Up to four block bits
    // of the number tell that cheaply: two blocks apart is more than SQ_DEPTH,
    // and an older way that aliases to a near block only keeps more bytes.
    genvar e;
    genvar w;
    generate
        for (e = 0; e < GRAN_SETS; e = e + 1) begin : g_set
            localparam [GRAN_SET_W-1:0] INDEX = e;

            wire       write_here;
            wire [7:0] bytes_new;
            wire [1:0] tag_match;
            wire [1:0] bytes_keep;
            wire       way_hit;
            wire       way;
            wire       evict;

            assign write_here = wr_en && ((wr_set_a == INDEX) || (wr_set_b == INDEX));
            assign bytes_new  = ((wr_set_a == INDEX) ? bytes_a : 8'h00) | ((wr_set_b == INDEX) ? bytes_b : 8'h00);
            assign tag_match[0] = way_valid_reg[2*e] && (way_tag_reg[2*e] == wr_tag);
            assign tag_match[1] = way_valid_reg[2*e+1] && (way_tag_reg[2*e+1] == wr_tag);
            assign way_hit = |tag_match;
            assign way     = way_hit                 ? tag_match[1] :
                             !way_valid_reg[2*e]     ? 1'b0 :
                             !way_valid_reg[2*e+1]   ? 1'b1 : !set_last_reg[e];
            assign evict   = !way_hit && (way ? way_valid_reg[2*e+1] : way_valid_reg[2*e]);

            if (GAP_W >= 2) begin : g_block
                wire [GAP_W-1:0] gap0;
                wire [GAP_W-1:0] gap1;

                assign gap0          = seq_reg[BLOCK_SH+:GAP_W] - way_num_reg[2*e][BLOCK_SH+:GAP_W];
                assign gap1          = seq_reg[BLOCK_SH+:GAP_W] - way_num_reg[2*e+1][BLOCK_SH+:GAP_W];
                assign bytes_keep[0] = tag_match[0] && (gap0 < 2);
                assign bytes_keep[1] = tag_match[1] && (gap1 < 2);
            end else begin : g_no_block
                assign bytes_keep = tag_match;
            end

            always @(posedge clk) begin
                if (rst || seq_wrap) begin
                    evict_valid_reg[e] <= 1'b0;
                    set_last_reg[e]    <= 1'b0;
                end else if (write_here) begin
                    set_last_reg[e] <= way;
                    if (evict) begin
                        evict_valid_reg[e] <= 1'b1;
                    end
                end
            end

            always @(posedge clk) begin
                if (write_here && evict) begin
                    evict_num_reg[e] <= way ? way_num_reg[2*e+1] : way_num_reg[2*e];
                end
            end

            for (w = 0; w < 2; w = w + 1) begin : g_way
                wire write_way;

                assign write_way = write_here && (way == w);

                always @(posedge clk) begin
                    if (rst || seq_wrap) begin
                        way_valid_reg[2*e+w] <= 1'b0;
                    end else if (write_way) begin
                        way_valid_reg[2*e+w] <= 1'b1;
                    end
                end

                always @(posedge clk) begin
                    if (write_way) begin
                        way_tag_reg[2*e+w]   <= wr_tag;
                        way_num_reg[2*e+w]   <= seq_reg;
                        way_bytes_reg[2*e+w] <= bytes_keep[w] ? (way_bytes_reg[2*e+w] | bytes_new) : bytes_new;
                    end
                end
            end
        end
    endgenerate

    // ========================================================================
    // Window capture
    // ========================================================================
    // The lookup is split over two registered stages because the window mux
    // of the load queue, the table read and the tag and number compares do
    // not fit one 2,778 ps cycle in series. The window is captured a cycle
    // before the table is read, and the table is read only once the store
    // queue head has reached the load's position, so every older store has
    // already written it. No younger store can leave before the load commits,
    // so the table and the counter hold still until the decision a cycle later.
    reg [             3:0] cap_valid_reg;
    reg [    LQ_PTR_W-1:0] cap_ptr_reg;
    reg [  4*SQ_PTR_W-1:0] cap_sq_pos_reg;
    reg [  4*SQ_PTR_W-1:0] cap_bound_reg;
    reg [4*GRAN_SET_W-1:0] cap_gran0_reg;
    reg [4*GRAN_SET_W-1:0] cap_gran1_reg;
    reg [             3:0] cap_gran1_en_reg;
    reg [4*GRAN_TAG_W-1:0] cap_tag0_reg;
    reg [4*GRAN_TAG_W-1:0] cap_tag1_reg;
    reg [            15:0] cap_bytes_reg;

    always @(posedge clk) begin
        if (rst || flush_valid) begin
            cap_valid_reg <= 4'b0000;
        end else begin
            cap_valid_reg <= win_ready;
        end
    end

    always @(posedge clk) begin
        cap_ptr_reg      <= rpl_ptr;
        cap_sq_pos_reg   <= win_sq_pos;
        cap_bound_reg    <= win_bound;
        cap_gran0_reg    <= win_gran0;
        cap_gran1_reg    <= win_gran1;
        cap_gran1_en_reg <= win_gran1_en;
        cap_tag0_reg     <= win_tag0;
        cap_tag1_reg     <= win_tag1;
        cap_bytes_reg    <= first_bytes;
    end

    // ========================================================================
    // Table read and number compare
    // ========================================================================
    reg  [         3:0] look_valid_reg;
    reg  [         3:0] look_hit_reg;
    reg  [LQ_PTR_W-1:0] look_ptr_reg;
    wire [         3:0] look_ready;
    wire [         3:0] look_hit;

    // A number n is inside the bound when 1 <= seq - n <= d, taken as
    // n in [seq - d, seq - 1] on the circle of numbers, which needs two
    // comparators after the table read instead of a subtract and a compare.
    // The tag compares run beside them.
    genvar s;
    generate
        for (s = 0; s < 4; s = s + 1) begin : g_look
            wire [  SQ_PTR_W-1:0] bound;
            wire [     SEQ_W-1:0] base;
            wire                  no_wrap;
            wire [GRAN_SET_W-1:0] set0;
            wire [GRAN_SET_W-1:0] set1;
            wire [GRAN_TAG_W-1:0] tag0;
            wire [GRAN_TAG_W-1:0] tag1;
            wire [           3:0] way_in;
            wire [           1:0] evict_in;
            wire                  in0;
            wire                  in1;

            assign bound   = cap_bound_reg[s*SQ_PTR_W+:SQ_PTR_W];
            assign base    = seq_reg - {{(SEQ_W - SQ_PTR_W) {1'b0}}, bound};
            assign no_wrap = (base <= seq_last_reg);
            assign set0    = cap_gran0_reg[s*GRAN_SET_W+:GRAN_SET_W];
            assign set1    = cap_gran1_reg[s*GRAN_SET_W+:GRAN_SET_W];
            assign tag0    = cap_tag0_reg[s*GRAN_TAG_W+:GRAN_TAG_W];
            assign tag1    = cap_tag1_reg[s*GRAN_TAG_W+:GRAN_TAG_W];

            // way_in[2*g + w] for granule g of the load and way w of its set
            for (w = 0; w < 4; w = w + 1) begin : g_way
                localparam [0:0] WAY = (w % 2 == 1);

                wire [GRAN_SET_W-1:0] set;
                wire [GRAN_TAG_W-1:0] tag;
                wire                  bytes;
                wire [GRAN_SET_W:0]   at;

                assign set        = (w < 2) ? set0 : set1;
                assign tag        = (w < 2) ? tag0 : tag1;
                assign at         = {set, WAY};

                // Only the first entry of the window has its address here, so
                // the others take any write to their granules.
                if (s == 0) begin : g_bytes
                    assign bytes = |(way_bytes_reg[at] & ((w < 2) ? cap_bytes_reg[7:0] : cap_bytes_reg[15:8]));
                end else begin : g_granule
                    assign bytes = 1'b1;
                end

                assign way_in[w] = way_valid_reg[at] && (way_tag_reg[at] == tag) && bytes &&
                                   in_window(way_num_reg[at], base, seq_last_reg, no_wrap);
            end

            assign evict_in[0] = evict_valid_reg[set0] &&
                                 in_window(evict_num_reg[set0], base, seq_last_reg, no_wrap);
            assign evict_in[1] = evict_valid_reg[set1] &&
                                 in_window(evict_num_reg[set1], base, seq_last_reg, no_wrap);

            assign in0 = way_in[0] || way_in[1] || evict_in[0];
            assign in1 = cap_gran1_en_reg[s] && (way_in[2] || way_in[3] || evict_in[1]);

            assign look_ready[s] = cap_valid_reg[s] &&
                                   (sq_head_ptr == cap_sq_pos_reg[s*SQ_PTR_W+:SQ_PTR_W]);
            assign look_hit[s]   = (bound != {SQ_PTR_W{1'b0}}) && (in0 || in1);
        end
    endgenerate

    always @(posedge clk) begin
        if (rst || flush_valid) begin
            look_valid_reg <= 4'b0000;
        end else begin
            look_valid_reg <= look_ready;
        end
    end

    always @(posedge clk) begin
        look_hit_reg <= look_hit;
        look_ptr_reg <= cap_ptr_reg;
    end

    // ========================================================================
    // Alignment to the current read pointer
    // ========================================================================
    // The read pointer may have moved on by up to four entries a cycle since
    // the capture, so window entry w takes the result looked up at slot
    // w + shift. A pointer pulled back reads as a shift of at least four.
    wire [LQ_IDX_W:0] shift;

    assign shift = lq_dist(rpl_ptr, look_ptr_reg);

    genvar k;
    generate
        for (k = 0; k < 4; k = k + 1) begin : g_align
            localparam [LQ_IDX_W:0] SLOT = k;

            reg slot_valid;
            reg slot_hit;

            always @(*) begin : b_select
                integer j;

                slot_valid = 1'b0;
                slot_hit   = 1'b0;
                for (j = k; j < 4; j = j + 1) begin
                    if (shift + SLOT == j[LQ_IDX_W:0]) begin
                        slot_valid = look_valid_reg[j];
                        slot_hit   = look_hit_reg[j];
                    end
                end
            end

            assign chk_valid[k] = slot_valid;
            assign chk_hit[k]   = slot_hit;
        end
    endgenerate

endmodule
