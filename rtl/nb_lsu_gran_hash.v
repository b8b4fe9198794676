// ============================================================================
// nb_lsu_gran_hash.v : granule table index of a physical granule
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_gran_hash #(
    parameter IDX_W = `NB_GRAN_SET_W
) (
    input  wire [`NB_GRAN_W-1:0] gran,
    output reg  [     IDX_W-1:0] idx
);

    // XOR fold of the whole granule address, so that regions a fixed
    // distance apart in different pages do not share entries
    always @* begin : b_fold
        integer bi;

        idx = {IDX_W{1'b0}};
        for (bi = 0; bi < `NB_GRAN_W; bi = bi + 1) begin
            idx[bi%IDX_W] = idx[bi%IDX_W] ^ gran[bi];
        end
    end

endmodule
