// ============================================================================
// nb_lsu_sb_search.v : store buffer byte search for loads and replay
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_sb_search #(
    parameter SB_ENTRIES = 8
) (
    input wire clk,
    input wire rst,

    // load searches: line in L2, bytes in L3
    input  wire [                  1:0] lds_valid,
    input  wire [     2*`NB_LINE_W-1:0] lds_line,
    input  wire [              2*3-1:0] lds_dw,
    output wire [2*8*`NB_WIN_BYTES-1:0] lds_data,
    output wire [  2*`NB_WIN_BYTES-1:0] lds_mask,

    // replay search: line in the request cycle, bytes one cycle later
    input  wire                       rps_valid,
    input  wire [     `NB_LINE_W-1:0] rps_line,
    input  wire [                2:0] rps_dw,
    output wire [8*`NB_WIN_BYTES-1:0] rps_data,
    output wire [  `NB_WIN_BYTES-1:0] rps_mask,

    // entries
    input wire [                 SB_ENTRIES-1:0] valid_vec,
    input wire [      SB_ENTRIES*SB_ENTRIES-1:0] older,
    input wire [      SB_ENTRIES*`NB_LINE_W-1:0] line,
    input wire [SB_ENTRIES*8*`NB_LINE_BYTES-1:0] data,
    input wire [  SB_ENTRIES*`NB_LINE_BYTES-1:0] mask
);

    localparam DATA_W = 8 * `NB_LINE_BYTES;
    localparam WIN_W = 8 * `NB_WIN_BYTES;
    localparam PORTS = 3;

    // Ports 0 and 1 serve the load pipes, port 2 the replay unit. The byte
    // hits of the window are registered in the search cycle, and the data is
    // read in the next cycle from entries that still hold it, even one
    // released in between. A store merged at that edge is also seen by the
    // store queue search of the same load, which then decides those bytes.
    localparam WIN_HITS = `NB_WIN_BYTES * SB_ENTRIES;

    wire    [           PORTS-1:0] srch_valid = {rps_valid, lds_valid};
    wire    [PORTS*`NB_LINE_W-1:0] srch_line = {rps_line, lds_line};
    wire    [         PORTS*3-1:0] srch_dw = {rps_dw, lds_dw};

    reg     [      SB_ENTRIES-1:0] match_vec                           [     0:PORTS-1];
    reg     [        WIN_HITS-1:0] hit_next                            [     0:PORTS-1];
    reg     [        WIN_HITS-1:0] hit_reg                             [     0:PORTS-1];
    reg     [                 2:0] dw_reg                              [     0:PORTS-1];
    reg     [                 6:0] win_byte;
    wire    [           WIN_W-1:0] win_data                            [     0:PORTS-1];
    wire    [   `NB_WIN_BYTES-1:0] win_mask                            [     0:PORTS-1];

    integer                        e;
    integer                        p;
    integer                        k;

    // ========================================================================
    // Entry fields
    // ========================================================================
    wire    [  `NB_LINE_BYTES-1:0] mask_entry                          [0:SB_ENTRIES-1];
    wire    [          DATA_W-1:0] data_entry                          [0:SB_ENTRIES-1];

    genvar ge;
    generate
        for (ge = 0; ge < SB_ENTRIES; ge = ge + 1) begin : g_entry
            assign mask_entry[ge] = mask[ge*`NB_LINE_BYTES+:`NB_LINE_BYTES];
            assign data_entry[ge] = data[ge*DATA_W+:DATA_W];
        end
    endgenerate

    // ========================================================================
    // Line match and byte hits
    // ========================================================================
    always @* begin
        for (p = 0; p < PORTS; p = p + 1) begin
            for (e = 0; e < SB_ENTRIES; e = e + 1) begin
                match_vec[p][e] = srch_valid[p] && valid_vec[e] &&
                                  (line[e*`NB_LINE_W+:`NB_LINE_W] == srch_line[p*`NB_LINE_W+:`NB_LINE_W]);
            end
            for (k = 0; k < `NB_WIN_BYTES; k = k + 1) begin
                // bytes past the end of the line never hit
                win_byte = {1'b0, srch_dw[p*3+:3], 3'b000} + k[6:0];
                for (e = 0; e < SB_ENTRIES; e = e + 1) begin
                    hit_next[p][k*SB_ENTRIES+e] = match_vec[p][e] && !win_byte[6] &&
                                                  mask_entry[e][win_byte[5:0]];
                end
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            for (p = 0; p < PORTS; p = p + 1) begin
                hit_reg[p] <= {WIN_HITS{1'b0}};
                dw_reg[p]  <= 3'd0;
            end
        end else begin
            for (p = 0; p < PORTS; p = p + 1) begin
                hit_reg[p] <= hit_next[p];
                dw_reg[p]  <= srch_dw[p*3+:3];
            end
        end
    end

    // ========================================================================
    // Youngest holder of each byte
    // ========================================================================
    genvar gp;
    genvar gk;
    generate
        for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
            for (gk = 0; gk < `NB_WIN_BYTES; gk = gk + 1) begin : g_byte
                localparam [5:0] WIN_BYTE = gk;

                // wraps past the end of the line, where no byte hits
                wire    [SB_ENTRIES-1:0] hit_vec = hit_reg[gp][gk*SB_ENTRIES+:SB_ENTRIES];
                wire    [           5:0] line_byte = {dw_reg[gp], 3'b000} + WIN_BYTE;
                reg     [SB_ENTRIES-1:0] pick_vec;
                reg     [           7:0] byte_data;
                integer                  n;
                integer                  m;

                always @* begin
                    byte_data = 8'd0;
                    for (n = 0; n < SB_ENTRIES; n = n + 1) begin
                        // youngest holder: no younger entry holds the byte
                        pick_vec[n] = hit_vec[n];
                        for (m = 0; m < SB_ENTRIES; m = m + 1) begin
                            if (hit_vec[m] && older[m*SB_ENTRIES+n]) begin
                                pick_vec[n] = 1'b0;
                            end
                        end
                        byte_data = byte_data | ({8{pick_vec[n]}} & data_entry[n][8*line_byte+:8]);
                    end
                end

                assign win_data[gp][8*gk+:8] = byte_data;
                assign win_mask[gp][gk]      = |hit_vec;
            end
        end
    endgenerate

    assign lds_data = {win_data[1], win_data[0]};
    assign lds_mask = {win_mask[1], win_mask[0]};
    assign rps_data = win_data[2];
    assign rps_mask = win_mask[2];

endmodule
