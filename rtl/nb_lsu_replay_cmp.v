// ============================================================================
// nb_lsu_replay_cmp.v : replayed value align and compare
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_replay_cmp (
    input  wire [8*`NB_WIN_BYTES-1:0] data_lo,
    input  wire [       `NB_XLEN-1:0] data_hi,
    input  wire                       split,
    input  wire [                2:0] offset,
    input  wire [     `NB_SIZE_W-1:0] size,
    input  wire                       signed_load,
    input  wire [       `NB_XLEN-1:0] premature,
    output reg  [       `NB_XLEN-1:0] replay_value,
    output wire                       value_match
);

    localparam WIN_BITS = 8 * `NB_WIN_BYTES;
    localparam HALF_BITS = `NB_XLEN;

    wire [WIN_BITS-1:0] window_bytes;
    wire [`NB_XLEN-1:0] raw_value;
    reg  [`NB_XLEN-1:0] size_mask;

    // Second line bytes follow the first line's last double word
    assign window_bytes = {split ? data_hi : data_lo[WIN_BITS-1:HALF_BITS], data_lo[HALF_BITS-1:0]};
    assign raw_value    = window_bytes[{1'b0, offset, 3'b000}+:`NB_XLEN];

    always @(*) begin
        case (size)
            `NB_SZ_BYTE: begin
                size_mask    = 64'h0000_0000_0000_00ff;
                replay_value = {{56{signed_load && raw_value[7]}}, raw_value[7:0]};
            end
            `NB_SZ_HALF: begin
                size_mask    = 64'h0000_0000_0000_ffff;
                replay_value = {{48{signed_load && raw_value[15]}}, raw_value[15:0]};
            end
            `NB_SZ_WORD: begin
                size_mask    = 64'h0000_0000_ffff_ffff;
                replay_value = {{32{signed_load && raw_value[31]}}, raw_value[31:0]};
            end
            default: begin
                size_mask    = 64'hffff_ffff_ffff_ffff;
                replay_value = raw_value;
            end
        endcase
    end

    assign value_match = ((replay_value ^ premature) & size_mask) == {`NB_XLEN{1'b0}};

endmodule
