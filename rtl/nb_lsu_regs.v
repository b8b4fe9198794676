// ============================================================================
// nb_lsu_regs.v : APB control and event counters
// ============================================================================
`include "nb_lsu_defs.vh"

module nb_lsu_regs (
    input  wire                          clk,
    input  wire                          rst,

    // APB slave
    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [11:0]                   s_apb_paddr,
    input  wire [31:0]                   s_apb_pwdata,
    output wire [31:0]                   s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr,

    // configuration
    output wire                          mode,
    output wire [`NB_FILTER_W-1:0]       filter,
    output wire                          pred_enable,
    output wire [31:0]                   pred_clear_period,

    // mode change handshake
    output wire                          mode_hold,
    input  wire                          lq_empty,
    input  wire                          sq_empty,
    input  wire                          sb_empty,

    // event counters
    input  wire [`NB_NUM_CNT*`NB_CNT_INC_W-1:0] cnt_inc
);

endmodule
