// ============================================================================
// nb_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

module nb_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WIDTH-1:0]  wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [WIDTH-1:0]  rd_data
);

    // Arrays above this size go to a macro
    localparam FLOP_MAX_BITS = 4096;

    generate
        if (DEPTH * WIDTH > FLOP_MAX_BITS && DEPTH > 64 && DEPTH <= 128 && WIDTH == 64) begin : g_regfile_128x64

            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (rd_en),
                .raddr_in (rd_addr),
                .rdata_out(rd_data),
                .wclk     (clk),
                .wen_in   (wr_en),
                .waddr_in (wr_addr),
                .wdata_in (wr_data),
                .wmask_in ({WIDTH{1'b1}})
            );

        end else begin : g_flops

            reg [WIDTH-1:0] mem [0:DEPTH-1];
            reg [WIDTH-1:0] rd_data_reg;

            always @(posedge clk) begin
                if (wr_en) begin
                    mem[wr_addr] <= wr_data;
                end
                if (rd_en) begin
                    rd_data_reg <= mem[rd_addr];
                end
            end

            assign rd_data = rd_data_reg;

        end
    endgenerate

endmodule
