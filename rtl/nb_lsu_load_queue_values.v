// ============================================================================
// nb_lsu_load_queue_values.v : load queue premature value banks
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_load_queue_values #(
    parameter LQ_DEPTH = 96,
    parameter LQ_IDX_W = $clog2(LQ_DEPTH)
) (
    input wire clk,
    input wire rst,

    // L3 entry write, per pipe
    input wire [           1:0] wr_valid,
    input wire [2*LQ_IDX_W-1:0] wr_idx,
    input wire [           1:0] wr_done,
    input wire [           1:0] wr_fault,
    input wire [2*`NB_XLEN-1:0] wr_value,

    // premature value read, data one cycle later
    input  wire                val_rd_en,
    input  wire [LQ_IDX_W-1:0] val_rd_idx,
    output wire [`NB_XLEN-1:0] val_rd_data
);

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
    // Value bank of each entry
    // ========================================================================
    reg [LQ_DEPTH-1:0] bank_reg;
    reg [LQ_DEPTH-1:0] wr_hit   [0:1];

    always @* begin : wr_hits
        integer i;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            wr_hit[0][i] = wr_valid[0] && (wr_at[0] == i[LQ_IDX_W-1:0]);
            wr_hit[1][i] = wr_valid[1] && (wr_at[1] == i[LQ_IDX_W-1:0]);
        end
    end

    // the bank of the last done write
    always @(posedge clk) begin : entry_bank
        integer i;
        integer p;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            if (rst) begin
                bank_reg[i] <= 1'b0;
            end else begin
                for (p = 0; p < 2; p = p + 1) begin
                    if (wr_hit[p][i] && wr_done[p] && !wr_fault[p]) begin
                        bank_reg[i] <= p[0];
                    end
                end
            end
        end
    end

    // ========================================================================
    // Premature values
    // ========================================================================
    wire [`NB_XLEN-1:0] bank_data    [0:1];
    reg                 val_bank_reg;

    genvar g;
    generate
        for (g = 0; g < 2; g = g + 1) begin : g_bank
            nb_ram_1r1w #(
                .DEPTH(LQ_DEPTH),
                .WIDTH(`NB_XLEN)
            ) u_value_ram (
                .clk    (clk),
                .wr_en  (wr_valid[g] && wr_done[g] && !wr_fault[g]),
                .wr_addr(wr_at[g]),
                .wr_data(wr_value[g*`NB_XLEN+:`NB_XLEN]),
                .rd_en  (val_rd_en),
                .rd_addr(val_rd_idx),
                .rd_data(bank_data[g])
            );
        end
    endgenerate

    localparam LQ_PADDED = 1 << LQ_IDX_W;

    // An index past the last entry reads bank 0. With a depth that is not a
    // power of two, a select past the end would be unknown in simulation.
    wire [LQ_PADDED-1:0] padded_bank;

    assign padded_bank[LQ_DEPTH-1:0] = bank_reg;

    generate
        if (LQ_PADDED > LQ_DEPTH) begin : g_pad
            assign padded_bank[LQ_PADDED-1:LQ_DEPTH] = {(LQ_PADDED - LQ_DEPTH) {1'b0}};
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            val_bank_reg <= 1'b0;
        end else if (val_rd_en) begin
            val_bank_reg <= padded_bank[val_rd_idx];
        end
    end

    assign val_rd_data = val_bank_reg ? bank_data[1] : bank_data[0];

endmodule
